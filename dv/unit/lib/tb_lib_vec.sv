module tb_lib_vec #(
    parameter  int unsigned Width = 16,
    parameter  int unsigned Ops   = 2000,
    localparam int unsigned IdxW  = (Width > 1) ? $clog2(Width) : 1,
    localparam int unsigned CntW  = $clog2(Width + 1)
) (
    input  logic clk_i,
    input  logic run_i,
    output logic done_o,
    output int   errors_o
);

  logic [Width-1:0] vec;
  logic valid;
  logic [IdxW-1:0] idx;
  logic [CntW-1:0] count;

  eb_find_first #(
      .Width(Width)
  ) u_find (
      .vec_i  (vec),
      .valid_o(valid),
      .idx_o  (idx)
  );

  eb_popcount #(
      .Width(Width)
  ) u_count (
      .vec_i  (vec),
      .count_o(count)
  );

  initial begin
    errors_o = 0;
    done_o = 1'b0;
    vec = '0;
    wait (run_i);

    for (int unsigned op = 0; op < Ops; op++) begin
      int unsigned kind;
      int first;
      int ones;
      @(negedge clk_i);
      kind = op % 4;
      if (op == 0) begin
        vec = '0;
      end else if (op == 1) begin
        vec = '1;
      end else if (kind == 0) begin
        vec = '0;
        vec[$urandom_range(Width-1)] = 1'b1;
      end else begin
        for (int unsigned i = 0; i < Width; i++) begin
          vec[i] = ($urandom_range(kind * 3) == 0);
        end
      end
      #1;

      // reference: scan from bit 0
      first = -1;
      ones  = 0;
      for (int i = Width - 1; i >= 0; i--) begin
        if (vec[i]) begin
          first = i;
          ones++;
        end
      end
      if (valid !== (first >= 0) || (first >= 0 && idx !== IdxW'(first))) begin
        $error("find_first %0d: vec %h gave valid %b idx %0d, expected %0d", Width, vec, valid,
               idx, first);
        errors_o++;
      end
      if (count !== CntW'(ones)) begin
        $error("popcount %0d: vec %h gave %0d, expected %0d", Width, vec, count, ones);
        errors_o++;
      end
    end
    done_o = 1'b1;
  end

endmodule
