module eb_secded_dec
  import eb_pkg::*;
(
  input  logic [EccCodeW-1:0] code_i,
  output logic [EccDataW-1:0] data_o,
  output logic [EccSynW-1:0]  syndrome_o,
  output logic                single_o,
  output logic                double_o
);

endmodule
