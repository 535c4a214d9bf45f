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
  function automatic logic [EccDataW-1:0][EccSynW-1:0] data_columns();
    logic [EccDataW-1:0][EccSynW-1:0] columns;
    int unsigned n;
    columns = '0;
    n = 0;
    for (int unsigned weight = 3; weight <= 5; weight += 2) begin
      for (int unsigned v = 0; v < 2 ** EccSynW; v++) begin
        if ($countones(v[EccSynW-1:0]) == weight && n < EccDataW) begin
          columns[n] = v[EccSynW-1:0];
          n++;
        end
      end
    end
    return columns;
  endfunction

  localparam logic [EccDataW-1:0][EccSynW-1:0] Columns = data_columns();

  logic [EccDataW-1:0] data;
  logic [EccSynW-1:0] check;
  logic [EccDataW-1:0] flip;
  logic check_bit;

  assign data = code_i[EccDataW-1:0];

  // check bits of the received data
  for (genvar i = 0; i < EccSynW; i++) begin : g_check
    logic [EccDataW-1:0] row;

    for (genvar j = 0; j < EccDataW; j++) begin : g_row
      assign row[j] = data[j] && Columns[j][i];
    end

    assign check[i] = ^row;
  end

  assign syndrome_o = check ^ code_i[EccCodeW-1:EccDataW];

  for (genvar j = 0; j < EccDataW; j++) begin : g_flip
    assign flip[j] = (syndrome_o == Columns[j]);
  end

  assign check_bit = $onehot(syndrome_o);
  assign data_o = data ^ flip;
  assign single_o = |flip || check_bit;
  assign double_o = |syndrome_o && !single_o;

  `EB_ASSERT_INIT(CodeWidth_A, EccCodeW == EccDataW + EccSynW)

endmodule
