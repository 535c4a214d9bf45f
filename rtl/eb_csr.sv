`include "eb_assert.svh"

module eb_csr
  import eb_pkg::*;
(
  input  logic                             clk_i,
  input  logic                             rst_ni,

  // apb4
  input  apb_req_t                         apb_req_i,
  output apb_rsp_t                         apb_rsp_o,

  // configuration
  output pair_cfg_t  [NumPairs-1:0]        pair_cfg_o,
  output logic       [NumPairs-1:0]        fence_clear_o,
  output fw_table_t                        fw_o,
  output irq_route_t [NumIrqs-1:0]         irq_route_o,
  output logic                             locked_o,

  // error injection
  output inj_cfg_t                         inj_o,
  input  logic                             inj_done_i,

  // ras register window
  output regwin_req_t                      ras_req_o,
  input  regwin_rsp_t                      ras_rsp_i,

  // pair state and events
  input  pair_stat_t [NumPairs-1:0]        pair_stat_i
);

endmodule
