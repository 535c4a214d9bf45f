`include "eb_assert.svh"

// manager write errors by what was written, and lines stopped by the firewall
module eb_cover_drain
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic b_err_i,
    input logic b_dev_i,
    input logic drop_i,
    input logic rd_err_req_i
);

  `EB_COVER(ErrMgrRespLineWrite_C, b_err_i && !b_dev_i)
  `EB_COVER(ErrMgrRespDeviceWrite_C, b_err_i && b_dev_i)
  `EB_COVER(ErrFirewallLineDrain_C, drop_i && !b_err_i && !rd_err_req_i)
  `EB_COVER(ErrFirewallReadIssue_C, rd_err_req_i && !b_err_i)

endmodule

bind eb_drain eb_cover_drain u_cover_drain (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .b_err_i     (b_err),
    .b_dev_i     (b_meta.dev),
    .drop_i      (drop),
    .rd_err_req_i(rd_err_req)
);
