`include "eb_assert.svh"

module eb_fwd
  import eb_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,

  // main-core reads per pair
  input  logic     [NumPairs-1:0]   req_valid_i,
  input  rd_req_t  [NumPairs-1:0]   req_i,
  output logic     [NumPairs-1:0]   req_ready_o,
  output logic     [NumPairs-1:0]   rsp_valid_o,
  output rd_rsp_t  [NumPairs-1:0]   rsp_o,
  input  logic     [NumPairs-1:0]   rsp_ready_i,

  // store buffer lookup
  output logic                      lk_valid_o,
  output fwd_lookup_t               lk_o,
  input  logic                      lk_ready_i,
  input  logic                      ov_valid_i,
  input  fwd_overlay_t              ov_i,
  output logic                      unpin_valid_o,
  output trk_t                      unpin_o,

  // manager reads through the drain
  output logic     [NumPairs-1:0]   mrd_valid_o,
  output mrd_req_t [NumPairs-1:0]   mrd_o,
  input  logic     [NumPairs-1:0]   mrd_ready_i,
  input  logic                      mrd_rsp_valid_i,
  input  pair_t                     mrd_rsp_pair_i,
  input  mrd_rsp_t                  mrd_rsp_i,

  // rollback marks the pair's reads stale
  input  logic     [NumPairs-1:0]   discard_i
);

endmodule
