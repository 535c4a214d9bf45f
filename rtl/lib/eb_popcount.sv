`include "eb_assert.svh"

module eb_popcount #(
    parameter  int unsigned Width = 16,
    localparam int unsigned CntW  = $clog2(Width + 1)
) (
    input  logic [Width-1:0] vec_i,
    output logic [ CntW-1:0] count_o
);

  localparam int unsigned Levels = (Width > 1) ? $clog2(Width) : 0;
  localparam int unsigned Leaves = 2 ** Levels;

  // adder tree, level 0 holds the input bits
  logic [CntW-1:0] sum[Levels+1][Leaves]  /* verilator split_var */;

  for (genvar n = 0; n < Leaves; n++) begin : g_leaf
    if (n < Width) begin : g_bit
      assign sum[0][n] = CntW'(vec_i[n]);
    end else begin : g_pad
      assign sum[0][n] = '0;
    end
  end

  for (genvar l = 1; l <= Levels; l++) begin : g_level
    for (genvar n = 0; n < Leaves; n++) begin : g_node
      if (n < (Leaves >> l)) begin : g_add
        assign sum[l][n] = sum[l-1][2*n] + sum[l-1][2*n+1];
      end else begin : g_unused
        assign sum[l][n] = '0;
      end
    end
  end

  assign count_o = sum[Levels][0];

  `EB_ASSERT_INIT(CountWidth_A, 2 ** CntW > Width)

endmodule
