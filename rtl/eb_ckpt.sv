`include "eb_assert.svh"

module eb_ckpt
  import eb_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,

  // checkpoint streams out of the cores
  input  logic       [NumCores-1:0]  ckpt_valid_i,
  input  ckpt_word_t [NumCores-1:0]  ckpt_data_i,
  output logic       [NumCores-1:0]  ckpt_ready_o,
  output logic       [NumCores-1:0]  free_o,
  output logic       [NumPairs-1:0]  done_o,

  // epoch outcome
  input  logic       [NumPairs-1:0]  commit_i,
  input  logic       [NumPairs-1:0]  discard_i,

  // restore into both cores of a pair
  input  logic       [NumPairs-1:0]  restore_start_i,
  output logic       [NumCores-1:0]  restore_valid_o,
  output ckpt_word_t [NumCores-1:0]  restore_data_o,
  output logic       [NumPairs-1:0]  restore_done_o,
  output logic       [NumPairs-1:0]  restore_err_o,

  // ecc
  input  inj_cfg_t                   inj_i,
  output logic                       inj_done_o,
  output err_evt_t                   ecc_o
);

endmodule
