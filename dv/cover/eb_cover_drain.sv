`include "eb_assert.svh"

// manager write errors by what was written, and lines stopped by the firewall
module eb_cover_drain
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic b_err,
    input logic b_dev,
    input logic drop,
    input logic rd_err_req
);

  `EB_COVER(ErrMgrRespLineWrite_C, b_err && !b_dev)
  `EB_COVER(ErrMgrRespDeviceWrite_C, b_err && b_dev)
  `EB_COVER(ErrFirewallLineDrain_C, drop && !b_err && !rd_err_req)
  `EB_COVER(ErrFirewallReadIssue_C, rd_err_req && !b_err)

endmodule

bind eb_drain eb_cover_drain u_cover_drain (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .b_err     (b_err),
    .b_dev     (b_meta.dev),
    .drop      (drop),
    .rd_err_req(rd_err_req)
);
