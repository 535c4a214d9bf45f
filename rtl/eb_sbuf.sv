`include "eb_assert.svh"

module eb_sbuf
  import eb_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // main-core write beats
  input  logic        [NumPairs-1:0]   wr_valid_i,
  input  sb_wr_t      [NumPairs-1:0]   wr_i,
  output logic        [NumPairs-1:0]   wr_ready_o,
  output logic        [NumPairs-1:0]   refuse_o,
  output refuse_e     [NumPairs-1:0]   refuse_reason_o,

  // gather registers
  input  logic        [NumPairs-1:0]   flush_i,
  output logic        [NumPairs-1:0]   gather_valid_o,
  output epoch_t      [NumPairs-1:0]   gather_epoch_o,

  // epoch outcome
  input  logic        [NumPairs-1:0]   commit_i,
  input  epoch_t      [NumPairs-1:0]   commit_epoch_i,
  input  logic        [NumPairs-1:0]   discard_i,
  input  logic        [NumPairs-1:0]   active_i,

  // quota
  input  logic        [NumPairs-1:0]   may_alloc_i,
  output alloc_evt_t                   alloc_o,
  output free_evt_t                    free_o,

  // fwd lookups
  input  logic                         fwd_lk_valid_i,
  input  fwd_lookup_t                  fwd_lk_i,
  output logic                         fwd_lk_ready_o,
  output logic                         fwd_ov_valid_o,
  output fwd_overlay_t                 fwd_ov_o,
  input  logic                         fwd_unpin_valid_i,
  input  trk_t                         fwd_unpin_i,

  // drain
  output logic        [NumPairs-1:0]   drain_avail_o,
  output drain_cand_t [NumPairs-1:0]   drain_cand_o,
  input  logic                         drain_pick_valid_i,
  input  pair_t                        drain_pick_i,
  output logic                         drain_pick_ready_o,
  output logic                         drain_line_valid_o,
  output drain_line_t                  drain_line_o,
  input  logic                         drain_line_ready_i,
  input  logic                         drain_free_valid_i,
  input  line_idx_t                    drain_free_i,
  output line_cnt_t   [NumPairs-1:0]   undrained_o,

  // ecc
  input  inj_cfg_t                     inj_i,
  output logic                         inj_done_o,
  output err_evt_t                     ecc_o
);

endmodule
