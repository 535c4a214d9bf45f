module eb_secded_enc
  import eb_pkg::*;
(
  input  logic [EccDataW-1:0] data_i,
  output logic [EccCodeW-1:0] code_o
);

endmodule
