`include "eb_assert.svh"

module eb_capture
  import eb_pkg::*;
#(
  parameter pair_t Pair    = '0,
  parameter bit    Checker = 1'b0
) (
  input  logic      clk_i,
  input  logic      rst_ni,

  // core port
  input  core_req_t axi_req_i,
  output core_rsp_t axi_rsp_o,

  // configuration
  input  fw_table_t fw_i,
  input  domain_t   domain_i,

  // epoch state of this core
  input  epoch_t    epoch_i,
  input  logic      retire_ok_i,
  input  logic      halt_i,
  output logic      idle_o,

  // close requests
  output logic      close_front_o,
  output logic      close_margin_o,

  // main writes into the store buffer
  output logic      sb_wr_valid_o,
  output sb_wr_t    sb_wr_o,
  input  logic      sb_wr_ready_i,

  // requests towards compare
  output logic      cmp_wr_valid_o,
  output cmp_wr_t   cmp_wr_o,
  input  logic      cmp_wr_ready_i,
  output logic      cmp_rd_valid_o,
  output cmp_rd_t   cmp_rd_o,
  input  logic      cmp_rd_ready_i,

  // main responses copied for the checker
  output logic      repl_r_valid_o,
  output repl_r_t   repl_r_o,
  output logic      repl_b_valid_o,
  output repl_b_t   repl_b_o,

  // checker responses from compare
  input  logic      chk_r_valid_i,
  input  core_r_t   chk_r_i,
  output logic      chk_r_ready_o,
  input  logic      chk_b_valid_i,
  input  core_b_t   chk_b_i,
  output logic      chk_b_ready_o,

  // main cacheable reads
  output logic      fwd_req_valid_o,
  output rd_req_t   fwd_req_o,
  input  logic      fwd_req_ready_i,
  input  logic      fwd_rsp_valid_i,
  input  rd_rsp_t   fwd_rsp_i,
  output logic      fwd_rsp_ready_o,

  // main device accesses and atomics
  output logic      io_req_valid_o,
  output io_req_t   io_req_o,
  input  logic      io_req_ready_i,
  input  logic      io_rsp_valid_i,
  input  io_rsp_t   io_rsp_i,
  output logic      io_rsp_ready_o,

  // decode and firewall errors
  output err_evt_t  err_o
);

endmodule
