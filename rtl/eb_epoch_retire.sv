`include "eb_assert.svh"

module eb_epoch_retire
  import eb_pkg::*;
(
    input logic clk_i,
    // the reset also disables the concurrent checks
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input count_t [1:0] count_i,
    input count_t [1:0] limit_i,
    input logic   [1:0] limit_we_i,
    input logic         lim_a_we_i,
    input logic         commit_i,
    input logic         restart_i,
    input logic         restart_prev_i,
    input logic   [1:0] ahead_main_i,
    input count_t       start_a_i,
    input count_t       lim_a_i,

    // permissions for the next cycle and as registered
    output logic [1:0] held_next_o,
    output logic [1:0] any_next_o,
    output logic [1:0] held_o,
    output logic [1:0] any_o,

    // the main core stands at the first instruction of its epoch, now and in the next cycle
    output logic front_next_o,
    output logic front_o
);

  localparam int unsigned NumRoles = 2;
  localparam int unsigned Main = 0;

  // a count that can rise by 2 in each of the two cycles between its port and the permission
  // must stay this far below the limit
  localparam int unsigned AnyMargin = 5;

  function automatic logic sum_equal(count_t a, count_t k, count_t b);
    count_t carry_in;
    count_t carry_out;
    carry_in  = a ^ k ^ b;
    carry_out = (a & k) | ((a | k) & ~b);
    return (carry_in == {carry_out[CountW-2:0], 1'b0}) && !carry_out[CountW-1];
  endfunction

  // permissions decided a cycle ahead from the registered count, which the core reported in the
  // cycle before. Held assumes the count has not moved since that report, which holds while the
  // core has waited at least that long with a request that must be its oldest unretired
  // instruction (K2). Any allows for a rise of up to 4. The cycles after a limit write and the
  // two after a restart, whose count jumps, are refused.
  logic [NumRoles-1:0] below_held_d;
  logic [NumRoles-1:0] below_any_d;
  logic [NumRoles-1:0] settled_d;
  logic [NumRoles-1:0] below_held_q;
  logic [NumRoles-1:0] below_any_q;
  logic [NumRoles-1:0] settled_q;
  logic                front_d;
  logic                front_settled_d;
  logic                front_q;
  logic                front_settled_q;

  always_comb begin
    for (int r = 0; r < NumRoles; r++) begin
      below_held_d[r] = count_i[r] < limit_i[r];
      below_any_d[r]  = below_held_d[r];
      for (int k = 1; k < AnyMargin; k++) begin
        below_any_d[r] = below_any_d[r] && !sum_equal(count_i[r], count_t'(k), limit_i[r]);
      end
      settled_d[r] = !limit_we_i[r] && !restart_i && !restart_prev_i;
    end
  end

  assign front_d = ((ahead_main_i == 2'd0) && (count_i[Main] == start_a_i)) ||
                   ((ahead_main_i == 2'd1) && (count_i[Main] == lim_a_i));
  assign front_settled_d = !limit_we_i[Main] && !lim_a_we_i && !commit_i && !restart_i &&
                           !restart_prev_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      below_held_q <= '0;
      below_any_q <= '0;
      settled_q <= '0;
      front_q <= 1'b0;
      front_settled_q <= 1'b0;
    end else begin
      below_held_q <= below_held_d;
      below_any_q <= below_any_d;
      settled_q <= settled_d;
      front_q <= front_d;
      front_settled_q <= front_settled_d;
    end
  end

  assign held_next_o = settled_d & below_held_d;
  assign any_next_o = settled_d & below_any_d;
  assign held_o = settled_q & below_held_q;
  assign any_o = settled_q & below_any_q;
  assign front_next_o = front_settled_d && front_d;
  assign front_o = front_settled_q && front_q;

  `EB_ASSERT(AnyWithinHeldNext, (any_next_o & ~held_next_o) == '0)

endmodule
