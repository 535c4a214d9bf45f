`include "eb_assert.svh"

module eb_capture_queue #(
    parameter int unsigned Width = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input  logic             push_i,
    input  logic [Width-1:0] push_data_i,
    output logic             full_o,
    output logic             full_next_o,

    output logic             head_valid_o,
    output logic [Width-1:0] head_o,
    input  logic             pop_i
);

  logic             head_valid_q;
  logic [Width-1:0] head_q;
  logic             tail_valid_q;
  logic [Width-1:0] tail_q;

  // the older entry sits in a register of its own, so no select stands behind it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_q       <= '0;
      tail_valid_q <= 1'b0;
      tail_q       <= '0;
    end else if (flush_i) begin
      head_valid_q <= 1'b0;
      tail_valid_q <= 1'b0;
    end else if (pop_i) begin
      head_valid_q <= tail_valid_q || push_i;
      head_q       <= tail_valid_q ? tail_q : push_data_i;
      tail_valid_q <= tail_valid_q && push_i;
      if (push_i) begin
        tail_q <= push_data_i;
      end
    end else if (push_i) begin
      if (head_valid_q) begin
        tail_valid_q <= 1'b1;
        tail_q       <= push_data_i;
      end else begin
        head_valid_q <= 1'b1;
        head_q       <= push_data_i;
      end
    end
  end

  assign full_o = tail_valid_q;

  always_comb begin
    if (flush_i) begin
      full_next_o = 1'b0;
    end else if (pop_i) begin
      full_next_o = tail_valid_q && push_i;
    end else if (push_i) begin
      full_next_o = head_valid_q || tail_valid_q;
    end else begin
      full_next_o = tail_valid_q;
    end
  end
  assign head_valid_o = head_valid_q;
  assign head_o       = head_q;

  `EB_ASSERT(PushRoom_A, push_i && !flush_i |-> !tail_valid_q)
  `EB_ASSERT(PopValid_A, pop_i && !flush_i |-> head_valid_q)
  `EB_ASSERT(TailBehindHead_A, tail_valid_q |-> head_valid_q)

endmodule
