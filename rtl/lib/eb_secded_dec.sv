`include "eb_assert.svh"

module eb_secded_dec
  import eb_pkg::*;
(
    input  logic [EccCodeW-1:0] code_i,
    output logic [EccDataW-1:0] data_o,
    output logic [ EccSynW-1:0] syndrome_o,
    output logic                single_o,
    output logic                double_o
);

  // same columns as the encoder
  function automatic logic [EccSynW-1:0] data_column(int unsigned j);
    int unsigned n;
    n = 0;
    for (int unsigned weight = 3; weight <= 5; weight += 2) begin
      for (int unsigned v = 0; v < 2 ** EccSynW; v++) begin
        if ($countones(v[EccSynW-1:0]) == weight) begin
          if (n == j) begin
            return v[EccSynW-1:0];
          end
          n++;
        end
      end
    end
    return '0;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // only the check half of the re-encoded word is needed
  logic [EccCodeW-1:0] recode;
  // verilator lint_on UNUSEDSIGNAL
  logic [EccDataW-1:0] data;
  logic [EccDataW-1:0] flip;
  logic check_bit;

  assign data = code_i[EccDataW-1:0];

  eb_secded_enc u_enc (
      .data_i(data),
      .code_o(recode)
  );

  assign syndrome_o = recode[EccCodeW-1:EccDataW] ^ code_i[EccCodeW-1:EccDataW];

  for (genvar j = 0; j < EccDataW; j++) begin : g_flip
    localparam logic [EccSynW-1:0] Column = data_column(j);
    assign flip[j] = (syndrome_o == Column);
  end

  assign check_bit = $onehot(syndrome_o);
  assign data_o = data ^ flip;
  assign single_o = |flip || check_bit;
  assign double_o = |syndrome_o && !single_o;

  `EB_ASSERT_INIT(CodeWidth_A, EccCodeW == EccDataW + EccSynW)

endmodule
