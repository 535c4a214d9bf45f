`include "eb_assert.svh"

module eb_epoch
  import eb_pkg::*;
#(
  parameter pair_t Pair = '0
) (
  input  logic        clk_i,
  input  logic        rst_ni,

  // control port
  input  ctrl_in_t    ctrl_main_i,
  input  ctrl_in_t    ctrl_chk_i,
  output count_t      limit_main_o,
  output count_t      limit_chk_o,
  output logic        close_req_o,
  output logic        halt_o,
  output logic        restart_o,

  // per-core epoch state for capture
  output epoch_t      epoch_main_o,
  output epoch_t      epoch_chk_o,
  output logic        retire_ok_main_o,
  output logic        retire_ok_chk_o,
  input  logic        main_idle_i,
  input  logic        chk_idle_i,

  // configuration
  input  pair_cfg_t   cfg_i,
  input  logic        fence_clear_i,

  // close triggers
  input  logic        refuse_i,
  input  refuse_e     refuse_reason_i,
  input  logic        close_front_i,
  input  logic        close_margin_i,
  input  logic        wm_close_i,
  input  logic        reclaim_close_i,
  input  logic        irq_close_i,

  // commit conditions
  input  cmp_status_t cmp_i,
  input  err_evt_t    mismatch_i,
  input  logic        gather_valid_i,
  input  epoch_t      gather_epoch_i,
  output logic        flush_o,
  input  logic        ckpt_done_i,
  input  logic        ckpt_free_main_i,
  input  logic        ckpt_free_chk_i,
  input  logic        commit_defer_i,

  // errors in pair state
  input  logic        uncorr_i,
  input  logic        fatal_i,

  // outcome
  output logic        commit_o,
  output epoch_t      commit_epoch_o,
  output logic        discard_o,

  // restore
  output logic        restore_start_o,
  input  logic        restore_done_i,
  input  logic        restore_err_i,

  // state
  output logic        active_o,
  output logic        fenced_o,
  output logic        restoring_o,
  output logic [1:0]  retries_o,
  output err_evt_t    err_o
);

endmodule
