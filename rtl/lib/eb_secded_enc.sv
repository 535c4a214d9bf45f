`include "eb_assert.svh"

module eb_secded_enc
  import eb_pkg::*;
(
    input  logic [EccDataW-1:0] data_i,
    output logic [EccCodeW-1:0] code_o
);

  // hsiao columns: the 56 weight-3 patterns, then the first 8 weight-5 patterns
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

  logic [EccSynW-1:0] check;

  for (genvar i = 0; i < EccSynW; i++) begin : g_check
    logic [EccDataW-1:0] row;

    for (genvar j = 0; j < EccDataW; j++) begin : g_row
      assign row[j] = data_i[j] && Columns[j][i];
    end

    assign check[i] = ^row;
  end

  assign code_o = {check, data_i};

  `EB_ASSERT_INIT(CodeWidth_A, EccCodeW == EccDataW + EccSynW)

endmodule
