`include "eb_assert.svh"

module eb_sbuf_tag_dec
  import eb_pkg::*;
  import eb_sbuf_pkg::*;
(
    input  tag_code_t code_i,
    output tag_rd_t   rd_o
);

  // the zero bits above the tag are not stored, so a correction there leaves the tag alone
  // verilator lint_off UNUSEDSIGNAL
  logic [EccDataW-1:0] data;
  // verilator lint_on UNUSEDSIGNAL

  eb_secded_dec u_dec (
      .code_i    ({code_i[TagCodeW-1-:EccSynW], (EccDataW - TagW)'(0), code_i[TagW-1:0]}),
      .data_o    (data),
      .syndrome_o(rd_o.syndrome),
      .single_o  (rd_o.corr),
      .double_o  (rd_o.uncorr)
  );

  assign rd_o.tag = data[TagW-1:0];

endmodule
