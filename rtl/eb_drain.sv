`include "eb_assert.svh"

module eb_drain
  import eb_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,

  // manager port
  output mgr_req_t                             mgr_req_o,
  input  mgr_rsp_t                             mgr_rsp_i,

  // configuration
  input  pair_cfg_t   [NumPairs-1:0]           cfg_i,
  input  fw_table_t                            fw_i,

  // committed lines
  input  logic        [NumPairs-1:0]           cand_valid_i,
  input  drain_cand_t [NumPairs-1:0]           cand_i,
  output logic                                 pick_valid_o,
  output pair_t                                pick_o,
  input  logic                                 pick_ready_i,
  input  logic                                 line_valid_i,
  input  drain_line_t                          line_i,
  output logic                                 line_ready_o,
  output logic                                 free_valid_o,
  output line_idx_t                            free_o,

  // released device writes
  input  logic        [NumPairs-1:0]           dwr_valid_i,
  input  mwr_req_t    [NumPairs-1:0]           dwr_i,
  output logic        [NumPairs-1:0]           dwr_ready_o,
  output logic        [NumPairs-1:0]           dwr_rsp_valid_o,
  output mwr_rsp_t                             dwr_rsp_o,

  // cacheable reads for fwd
  input  logic        [NumPairs-1:0]           frd_valid_i,
  input  mrd_req_t    [NumPairs-1:0]           frd_i,
  output logic        [NumPairs-1:0]           frd_ready_o,
  output logic                                 frd_rsp_valid_o,
  output pair_t                                frd_rsp_pair_o,
  output mrd_rsp_t                             frd_rsp_o,

  // device reads for eb_io
  input  logic        [NumPairs-1:0]           ird_valid_i,
  input  mrd_req_t    [NumPairs-1:0]           ird_i,
  output logic        [NumPairs-1:0]           ird_ready_o,
  output logic                                 ird_rsp_valid_o,
  output pair_t                                ird_rsp_pair_o,
  output mrd_rsp_t                             ird_rsp_o,

  // accounting and errors
  output logic        [NumPairs-1:0][DrainIncW-1:0] drained_o,
  output err_evt_t                             err_o
);

endmodule
