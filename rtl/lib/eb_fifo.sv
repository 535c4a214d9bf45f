`include "eb_assert.svh"

module eb_fifo #(
    parameter  int unsigned Width = 8,
    parameter  int unsigned Depth = 4,
    localparam int unsigned CntW  = $clog2(Depth + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic             push_valid_i,
    input  logic [Width-1:0] push_data_i,
    output logic             push_ready_o,
    output logic             pop_valid_o,
    output logic [Width-1:0] pop_data_o,
    input  logic             pop_ready_i,
    output logic [ CntW-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);

  logic [Width-1:0] mem_q[Depth];
  logic [PtrW-1:0] wr_ptr_d;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_d;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CntW-1:0] count_d;
  logic [CntW-1:0] count_q;
  logic push;
  logic pop;

  // ready is held low in reset and during a flush so that no push is lost
  assign push_ready_o = rst_ni && !flush_i && (count_q != CntW'(Depth));
  assign pop_valid_o = (count_q != '0);
  assign count_o = count_q;

  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // pointers and count
  always_comb begin
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    count_d  = count_q;
    if (flush_i) begin
      wr_ptr_d = '0;
      rd_ptr_d = '0;
      count_d  = '0;
    end else begin
      if (push) begin
        wr_ptr_d = (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_d = (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_d = count_q + 1'b1;
      end else if (pop && !push) begin
        count_d = count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  // storage, read by a select over the used words only
  always_comb begin
    pop_data_o = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (rd_ptr_q == PtrW'(i)) begin
        pop_data_o = mem_q[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= push_data_i;
    end
  end

  `EB_ASSERT(CountRange_A, count_q <= CntW'(Depth))
  `EB_ASSERT(PtrRange_A, 32'(wr_ptr_q) < Depth && 32'(rd_ptr_q) < Depth)
  `EB_ASSERT(PtrDistance_A, (32'(wr_ptr_q) + Depth - 32'(rd_ptr_q)) % Depth == 32'(count_q) % Depth)
  `EB_ASSERT(NoPushWhenFull_A, count_q == CntW'(Depth) |-> !push)
  `EB_ASSERT(CtrlKnown_A, !$isunknown({push_valid_i, pop_ready_i, flush_i}))

endmodule
