`include "eb_assert.svh"

module eb_find_first #(
    parameter  int unsigned Width = 16,
    localparam int unsigned IdxW  = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [Width-1:0] vec_i,
    output logic             valid_o,
    output logic [ IdxW-1:0] idx_o
);

  localparam int unsigned Levels = (Width > 1) ? $clog2(Width) : 0;
  localparam int unsigned Leaves = 2 ** Levels;

  // binary tree, the lower half wins at every node
  for (genvar l = 0; l <= Levels; l++) begin : g_level
    localparam int unsigned Nodes = Leaves >> l;

    logic [Nodes-1:0] found;
    logic [Nodes-1:0][IdxW-1:0] idx;

    for (genvar n = 0; n < Nodes; n++) begin : g_node
      if (l == 0) begin : g_leaf
        if (n < Width) begin : g_bit
          assign found[n] = vec_i[n];
        end else begin : g_pad
          assign found[n] = 1'b0;
        end
        assign idx[n] = '0;
      end else begin : g_pick
        logic low;

        assign low = g_level[l-1].found[2*n];
        assign found[n] = low || g_level[l-1].found[2*n+1];
        assign idx[n] = low ? g_level[l-1].idx[2*n] : g_level[l-1].idx[2*n+1] | IdxW'(2 ** (l - 1));
      end
    end
  end

  assign valid_o = g_level[Levels].found[0];
  assign idx_o   = g_level[Levels].idx[0];

  `EB_ASSERT_INIT(IndexWidth_A, 2 ** IdxW >= Width)

endmodule
