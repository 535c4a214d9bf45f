`include "eb_assert.svh"

module eb_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    input  logic            advance_i,
    output logic            valid_o,
    output logic [   N-1:0] gnt_o,
    output logic [IdxW-1:0] idx_o
);

  // requesters below the pointer wait for the next round
  logic [N-1:0] mask_q;
  logic [N-1:0] mask_d;
  logic [N-1:0] req_masked;
  logic masked_valid;
  logic [IdxW-1:0] masked_idx;
  logic [IdxW-1:0] any_idx;

  assign req_masked = req_i & mask_q;

  eb_find_first #(
      .Width(N)
  ) u_masked (
      .vec_i  (req_masked),
      .valid_o(masked_valid),
      .idx_o  (masked_idx)
  );

  eb_find_first #(
      .Width(N)
  ) u_any (
      .vec_i  (req_i),
      .valid_o(valid_o),
      .idx_o  (any_idx)
  );

  assign idx_o = masked_valid ? masked_idx : any_idx;
  assign gnt_o = valid_o ? N'(1) << idx_o : '0;

  // next round starts above the granted requester
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      mask_d[i] = i > 32'(idx_o);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= {N{1'b1}};
    end else if (advance_i && valid_o) begin
      mask_q <= mask_d;
    end
  end

  `EB_ASSERT(GrantOneHot_A, $onehot0(gnt_o))
  `EB_ASSERT(GrantRequested_A, (gnt_o & ~req_i) == '0)
  `EB_ASSERT(ValidAny_A, valid_o == |req_i)
  `EB_ASSERT(CtrlKnown_A, !$isunknown({req_i, advance_i}))

endmodule
