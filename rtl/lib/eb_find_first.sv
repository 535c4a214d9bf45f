module eb_find_first #(
  parameter int unsigned Width = 16,
  localparam int unsigned IdxW = (Width > 1) ? $clog2(Width) : 1
) (
  input  logic [Width-1:0] vec_i,
  output logic             valid_o,
  output logic [IdxW-1:0]  idx_o
);

endmodule
