`include "eb_assert.svh"

module eb_compare
  import eb_pkg::*;
#(
  parameter pair_t Pair = '0
) (
  input  logic                clk_i,
  input  logic                rst_ni,

  // main requests, a read record reserves len+1 replication beats
  input  logic                main_wr_valid_i,
  input  cmp_wr_t             main_wr_i,
  output logic                main_wr_ready_o,
  input  logic                main_rd_valid_i,
  input  cmp_rd_t             main_rd_i,
  output logic                main_rd_ready_o,

  // main responses to replicate
  input  logic                repl_r_valid_i,
  input  repl_r_t             repl_r_i,
  input  logic                repl_b_valid_i,
  input  repl_b_t             repl_b_i,

  // checker requests
  input  logic                chk_wr_valid_i,
  input  cmp_wr_t             chk_wr_i,
  output logic                chk_wr_ready_o,
  input  logic                chk_rd_valid_i,
  input  cmp_rd_t             chk_rd_i,
  output logic                chk_rd_ready_o,

  // checker responses
  output logic                chk_r_valid_o,
  output core_r_t             chk_r_o,
  input  logic                chk_r_ready_i,
  output logic                chk_b_valid_o,
  output core_b_t             chk_b_o,
  input  logic                chk_b_ready_i,

  // control port taps
  input  ctrl_in_t            ctrl_main_i,
  input  ctrl_in_t            ctrl_chk_i,
  input  logic                ckpt_ready_main_i,
  input  logic                ckpt_ready_chk_i,

  // configuration and control
  input  logic [TimeoutW-1:0] stall_timeout_i,
  input  logic                halt_i,
  input  logic                discard_i,
  input  logic                force_mismatch_i,
  input  inj_cfg_t            inj_i,
  output logic                inj_done_o,

  // results
  output cmp_status_t         status_o,
  output err_evt_t            mismatch_o,
  output err_evt_t            ecc_o
);

endmodule
