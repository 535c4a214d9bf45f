`include "eb_assert.svh"

module eb_top
  import eb_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,

  // core ports, core 2p is the main core of pair p and 2p+1 its checker
  input  core_req_t [NumCores-1:0]   core_req_i,
  output core_rsp_t [NumCores-1:0]   core_rsp_o,
  input  ctrl_in_t  [NumCores-1:0]   ctrl_i,
  output ctrl_out_t [NumCores-1:0]   ctrl_o,

  // manager port
  output mgr_req_t                   mgr_req_o,
  input  mgr_rsp_t                   mgr_rsp_i,

  // registers
  input  apb_req_t                   apb_req_i,
  output apb_rsp_t                   apb_rsp_o,

  // interrupts and escalation
  input  logic      [NumIrqs-1:0]    irq_i,
  output logic      [NumPairs-1:0]   nmi_o,
  output logic                       fault_no
);

endmodule
