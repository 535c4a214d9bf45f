`include "eb_assert.svh"

module eb_quota
  import eb_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,

  input  pair_cfg_t [NumPairs-1:0]   cfg_i,
  input  logic      [NumPairs-1:0]   active_i,

  // line events from the store buffer
  input  alloc_evt_t                 alloc_i,
  input  free_evt_t                  free_i,

  // epoch outcome
  input  logic      [NumPairs-1:0]   commit_i,
  input  epoch_t    [NumPairs-1:0]   commit_epoch_i,
  input  logic      [NumPairs-1:0]   discard_i,

  // results
  output logic      [NumPairs-1:0]   may_alloc_o,
  output logic      [NumPairs-1:0]   wm_close_o,
  output logic      [NumPairs-1:0]   reclaim_close_o,
  output line_cnt_t [NumPairs-1:0]   lines_o
);

endmodule
