// bound into eb_epoch: an epoch commits, and so releases its writes to the manager port, only
// after the compare unit reported its checkpoint signatures equal and while no main-core record
// of it waits unmatched
module eb_commit_gate_props
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input cmp_status_t cmp_i,
    input logic        commit_o,
    input epoch_t      commit_epoch_o,
    input logic        discard_o
);

  localparam int unsigned NumEpochs = 2 ** EpochW;

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // equal signatures reported per epoch number since its last commit or the last rollback
  logic [NumEpochs-1:0] equal_q;
  logic [NumEpochs-1:0] equal_now;
  logic [NumEpochs-1:0] equal_prev_q;
  logic                 pend_prev_q;
  epoch_t               pend_epoch_prev_q;

  always_comb begin
    equal_now = equal_q;
    if (cmp_i.sig_valid && cmp_i.sig_equal) equal_now[cmp_i.sig_epoch] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      equal_q           <= '0;
      equal_prev_q      <= '0;
      pend_prev_q       <= 1'b0;
      pend_epoch_prev_q <= '0;
    end else begin
      equal_q <= equal_now;
      if (commit_o) equal_q[commit_epoch_o] <= 1'b0;
      if (discard_o) equal_q <= '0;
      equal_prev_q      <= equal_now;
      pend_prev_q       <= cmp_i.pend_valid;
      pend_epoch_prev_q <= cmp_i.pend_epoch;
    end
  end

  // the commit leaves one cycle after its decision
  logic compared_equal;
  logic nothing_pending;

  assign compared_equal  = equal_prev_q[commit_epoch_o];
  assign nothing_pending = !(pend_prev_q && (pend_epoch_prev_q == commit_epoch_o));

  always_comb begin
    if (rst_ni && started_q) begin
      commit_after_equal : assert (!commit_o || compared_equal);
      commit_nothing_pending : assert (!commit_o || nothing_pending);
      // induction aid: the unit's own record of an equal signature is backed by a report
      signature_seen : assert (!eb_epoch.sig_ok_q || equal_q[eb_epoch.ep_a_q]);
    end
  end

endmodule

bind eb_epoch eb_commit_gate_props u_commit_gate_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cmp_i         (cmp_i),
    .commit_o      (commit_o),
    .commit_epoch_o(commit_epoch_o),
    .discard_o     (discard_o)
);
