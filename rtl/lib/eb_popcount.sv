module eb_popcount #(
  parameter int unsigned Width = 16,
  localparam int unsigned CntW = $clog2(Width + 1)
) (
  input  logic [Width-1:0] vec_i,
  output logic [CntW-1:0]  count_o
);

endmodule
