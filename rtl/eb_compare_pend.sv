`include "eb_assert.svh"

module eb_compare_pend
  import eb_pkg::*;
#(
    parameter  int unsigned Depth = 32,
    localparam int unsigned CntW  = $clog2(Depth + 1),
    localparam int unsigned PtrW  = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              push_i,
    input  epoch_t            push_epoch_i,
    input  logic              match_i,
    output logic   [CntW-1:0] count_o,
    output logic              pend_valid_o,
    output epoch_t            pend_epoch_o
);

  logic   [PtrW-1:0] wr_ptr_q;
  logic   [PtrW-1:0] match_ptr_q;
  logic   [PtrW-1:0] match_ptr_d;
  logic   [CntW-1:0] count_q;
  logic              push;
  logic              match;
  logic              bypass_q;
  epoch_t            bypass_epoch_q;
  epoch_t            ram_epoch;

  assign push  = push_i && !flush_i;
  assign match = match_i && !flush_i;

  always_comb begin
    match_ptr_d = match_ptr_q;
    if (flush_i) begin
      match_ptr_d = '0;
    end else if (match) begin
      match_ptr_d = (match_ptr_q == PtrW'(Depth - 1)) ? '0 : match_ptr_q + 1'b1;
    end
  end

  // epoch of every unmatched record, read at the oldest
  eb_ram_1r1w #(
      .Depth(Depth),
      .Width(EpochW)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (push),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_epoch_i),
      .re_i   (1'b1),
      .raddr_i(match_ptr_d),
      .rdata_o(ram_epoch)
  );

  // a read of the slot written in the same cycle returns old data, so bypass it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q       <= '0;
      match_ptr_q    <= '0;
      count_q        <= '0;
      bypass_q       <= 1'b0;
      bypass_epoch_q <= '0;
    end else begin
      match_ptr_q    <= match_ptr_d;
      bypass_q       <= push && (wr_ptr_q == match_ptr_d);
      bypass_epoch_q <= push_epoch_i;
      if (flush_i) begin
        wr_ptr_q <= '0;
        count_q  <= '0;
      end else begin
        if (push) begin
          wr_ptr_q <= (wr_ptr_q == PtrW'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
        end
        count_q <= count_q + CntW'(push) - CntW'(match);
      end
    end
  end

  assign count_o      = count_q;
  assign pend_valid_o = (count_q != '0);
  assign pend_epoch_o = bypass_q ? bypass_epoch_q : ram_epoch;

  `EB_ASSERT(a_no_overflow, push_i && !match_i |-> count_q < CntW'(Depth))
  `EB_ASSERT(a_no_underflow, match_i |-> count_q != '0)

endmodule
