`include "eb_assert.svh"

module eb_epoch_next
  import eb_pkg::*;
(
    input logic clk_i,
    // the reset also disables the concurrent checks
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic   [BudgetW-1:0] budget_i,
    input count_t               lim_a_i,
    input logic                 lim_a_we_i,
    input count_t               count_main_i,
    input count_t               count_chk_i,

    // budget limit after the oldest open epoch
    output count_t       next_o,
    output logic   [1:0] next_age_o,

    // margin close target
    output count_t margin_o,
    output logic   margin_below_o,
    output logic   lim_a_we_q_o
);

  localparam int unsigned HighW = CountW - BudgetW;
  localparam int unsigned MarginShift = $clog2(CloseMargin);

  // increment in 16-bit pieces, each selected by the and of the pieces below it, so no carry
  // ripples through more than one piece
  function automatic count_t increment(count_t value);
    count_t result;
    logic   carry;
    carry = 1'b1;
    for (int piece = 0; piece < CountW / 16; piece++) begin
      result[16*piece+:16] = carry ? value[16*piece+:16] + 16'd1 : value[16*piece+:16];
      carry = carry && (&value[16*piece+:16]);
    end
    return result;
  endfunction

  // next limit, split add to keep the carry chain short
  logic   [BudgetW-1:0] budget_q;
  logic   [BudgetW-1:0] budget_eff;
  logic   [  BudgetW:0] next_low_q;
  logic   [  HighW-1:0] next_high_q;
  count_t               next_q;
  logic   [        1:0] next_age_q;

  assign budget_eff = (budget_q == '0) ? BudgetW'(1) : budget_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_q <= '0;
      next_low_q <= '0;
      next_high_q <= '0;
      next_q <= '0;
      next_age_q <= '0;
    end else begin
      budget_q <= budget_i;
      next_low_q <= {1'b0, lim_a_i[BudgetW-1:0]} + {1'b0, budget_eff};
      next_high_q <= lim_a_i[CountW-1:BudgetW];
      next_q <= {
        next_low_q[BudgetW] ? HighW'(increment(count_t'(next_high_q))) : next_high_q,
        next_low_q[BudgetW-1:0]
      };
      if (lim_a_we_i || (budget_i != budget_q)) begin
        next_age_q <= '0;
      end else if (next_age_q != 2'd2) begin
        next_age_q <= next_age_q + 1'b1;
      end
    end
  end

  // margin close target, three cycles behind the port counts, which rise by 6 at most in that
  // time; the counts come from registers, so the larger one and the increment share a cycle
  count_t                          count_max;
  logic   [CountW-MarginShift-1:0] margin_sum;
  count_t                          margin_q;
  count_t                          margin_use_q;
  logic                            margin_below_q;
  logic                            lim_a_we_q;

  assign count_max  = (count_main_i > count_chk_i) ? count_main_i : count_chk_i;
  assign margin_sum = (CountW - MarginShift)'(increment(count_max >> MarginShift));
  `EB_ASSERT_INIT(MarginPowerOfTwo, CloseMargin == (1 << MarginShift))

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      margin_q <= '0;
      margin_use_q <= '0;
      margin_below_q <= 1'b0;
      lim_a_we_q <= 1'b0;
    end else begin
      margin_q <= {margin_sum, count_max[MarginShift-1:0]};
      margin_use_q <= margin_q;
      margin_below_q <= margin_q < lim_a_i;
      lim_a_we_q <= lim_a_we_i;
    end
  end

  assign next_o = next_q;
  assign next_age_o = next_age_q;
  assign margin_o = margin_use_q;
  assign margin_below_o = margin_below_q;
  assign lim_a_we_q_o = lim_a_we_q;

endmodule
