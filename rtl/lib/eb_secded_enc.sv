`include "eb_assert.svh"

module eb_secded_enc
  import eb_pkg::*;
(
    input  logic [EccDataW-1:0] data_i,
    output logic [EccCodeW-1:0] code_o
);

  // hsiao columns: the 56 weight-3 patterns, then the first 8 weight-5 patterns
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

  function automatic logic [EccSynW-1:0][EccDataW-1:0] check_rows();
    logic [EccSynW-1:0][EccDataW-1:0] rows;
    for (int unsigned j = 0; j < EccDataW; j++) begin
      for (int unsigned i = 0; i < EccSynW; i++) begin
        rows[i][j] = data_column(j) [i];
      end
    end
    return rows;
  endfunction

  localparam logic [EccSynW-1:0][EccDataW-1:0] CheckRows = check_rows();

  logic [EccSynW-1:0] check;

  for (genvar i = 0; i < EccSynW; i++) begin : g_check
    assign check[i] = ^(data_i & CheckRows[i]);
  end

  assign code_o = {check, data_i};

  `EB_ASSERT_INIT(CodeWidth_A, EccCodeW == EccDataW + EccSynW)

endmodule
