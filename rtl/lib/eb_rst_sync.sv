`include "eb_assert.svh"

module eb_rst_sync (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

endmodule
