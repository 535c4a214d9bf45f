`include "eb_assert.svh"

module eb_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    // the release one cycle ahead, for registers that must act in the first cycle after it
    output logic early_rst_no
);

  logic meta_q;
  logic early_q;
  logic sync_q;

  // the first stage can go metastable in the cycle in which rst_ni rises, so the early release
  // is taken from the second stage and the ready registers never see an unsettled reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q  <= 1'b0;
      early_q <= 1'b0;
      sync_q  <= 1'b0;
    end else begin
      meta_q  <= 1'b1;
      early_q <= meta_q;
      sync_q  <= early_q;
    end
  end

  assign rst_no = sync_q;
  assign early_rst_no = early_q;

  `EB_ASSERT(ReleaseOrder_A, rst_no |-> early_q)

endmodule
