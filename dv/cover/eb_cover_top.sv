`include "eb_assert.svh"

// block reset under traffic and the requests that meet across pairs
module eb_cover_top
  import eb_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input core_req_t [NumCores-1:0] core_req_i,
    input ctrl_in_t  [NumCores-1:0] ctrl_i,
    input ctrl_out_t [NumCores-1:0] ctrl_o,
    input mgr_req_t                 mgr_req_i,
    input mgr_rsp_t                 mgr_rsp_i,
    input apb_req_t                 apb_req_i,
    input logic      [NumPairs-1:0] halt_i,
    input logic      [NumPairs-1:0] restoring_i,
    input logic      [NumPairs-1:0] nmi_i,
    input logic      [NumPairs-1:0] commit_i,
    input logic      [NumPairs-1:0] discard_i,
    input logic      [NumPairs-1:0] refuse_i,
    input logic      [NumPairs-1:0] ird_valid_i,
    input logic      [NumPairs-1:0] dwr_valid_i,
    input logic      [NumPairs-1:0] lock_held_i,
    input logic                     irq_pending_i,
    input logic      [NumPairs-1:0] sb_wr_valid_i,
    input sb_wr_t    [NumPairs-1:0] sb_wr_i
);

  // state seen in the cycle before the reset fell; these registers keep their value through
  // the reset on purpose
  logic core_busy_q;
  logic mgr_busy_q;
  logic apb_busy_q;
  logic rollback_q;
  logic nmi_q;
  logic io_busy_q;
  logic irq_q;
  logic reset_q;
  logic [7:0] mgr_out_q;

  logic core_busy;

  always_comb begin
    core_busy = 1'b0;
    for (int c = 0; c < NumCores; c++) begin
      core_busy |= core_req_i[c].aw_valid || core_req_i[c].w_valid || core_req_i[c].ar_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    reset_q <= rst_ni;
    if (rst_ni) begin
      core_busy_q <= core_busy;
      mgr_busy_q  <= mgr_out_q != '0;
      apb_busy_q  <= apb_req_i.psel;
      rollback_q  <= |(halt_i | restoring_i);
      nmi_q       <= |nmi_i;
      io_busy_q   <= |(ird_valid_i | dwr_valid_i | lock_held_i);
      irq_q       <= irq_pending_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mgr_out_q <= '0;
    end else begin
      mgr_out_q <= mgr_out_q
          + 8'(mgr_req_i.ar_valid && mgr_rsp_i.ar_ready)
          + 8'(mgr_req_i.aw_valid && mgr_rsp_i.aw_ready)
          - 8'(mgr_rsp_i.r_valid && mgr_req_i.r_ready && mgr_rsp_i.r.last)
          - 8'(mgr_rsp_i.b_valid && mgr_req_i.b_ready);
    end
  end

  logic reset_fell;

  assign reset_fell = reset_q && !rst_ni;

  ResetCoreTraffic_C :
  cover property (@(posedge clk_i) reset_fell && core_busy_q);
  ResetManagerTraffic_C :
  cover property (@(posedge clk_i) reset_fell && mgr_busy_q);
  ResetRegisterAccess_C :
  cover property (@(posedge clk_i) reset_fell && apb_busy_q);
  ResetRollback_C :
  cover property (@(posedge clk_i) reset_fell && rollback_q);
  ResetEscalation_C :
  cover property (@(posedge clk_i) reset_fell && nmi_q);
  ResetDeviceAccess_C :
  cover property (@(posedge clk_i) reset_fell && io_busy_q);
  ResetIrqPending_C :
  cover property (@(posedge clk_i) reset_fell && irq_q);

  // requests that meet
  logic two_commits;
  logic commit_and_discard;
  logic two_refused;
  logic same_line_writes;

  always_comb begin
    two_commits = 1'b0;
    commit_and_discard = 1'b0;
    two_refused = 1'b0;
    same_line_writes = 1'b0;
    for (int a = 0; a < NumPairs; a++) begin
      for (int b = 0; b < NumPairs; b++) begin
        if (a != b) begin
          two_commits |= commit_i[a] && commit_i[b];
          commit_and_discard |= commit_i[a] && discard_i[b];
          two_refused |= refuse_i[a] && refuse_i[b];
          same_line_writes |= sb_wr_valid_i[a] && sb_wr_valid_i[b]
              && (sb_wr_i[a].addr[AddrW-1:LineOffW] == sb_wr_i[b].addr[AddrW-1:LineOffW]);
        end
      end
    end
  end

  `EB_COVER(MeetTwoPairsCommit_C, two_commits)
  `EB_COVER(MeetCommitAndDiscard_C, commit_and_discard)
  `EB_COVER(MeetTwoPairsRefused_C, two_refused)
  `EB_COVER(MeetTwoPairsSameLine_C, same_line_writes)

  // K5 at the port, where a main core's checkpoint word waits for ckpt_ready
  logic [NumCores-1:0] ckpt_wait_q;
  logic [NumCores-1:0] ckpt_still;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ckpt_wait_q <= '0;
    end else begin
      for (int c = 0; c < NumCores; c++) begin
        ckpt_wait_q[c] <= ctrl_i[c].ckpt_valid && !ctrl_o[c].ckpt_ready;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      ckpt_still[c] = ckpt_wait_q[c] && ctrl_i[c].ckpt_valid && (c % 2 == 0);
    end
  end

  `EB_COVER(K5CheckpointBackpressure_C, |ckpt_still)

endmodule

bind eb_top eb_cover_top u_cover_top (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .core_req_i   (core_req_i),
    .ctrl_i       (ctrl_i),
    .ctrl_o       (ctrl_o),
    .mgr_req_i    (mgr_req_o),
    .mgr_rsp_i    (mgr_rsp_i),
    .apb_req_i    (apb_req_i),
    .halt_i       (halt),
    .restoring_i  (restoring),
    .nmi_i        (nmi_o),
    .commit_i     (commit),
    .discard_i    (discard),
    .refuse_i     (refuse),
    .ird_valid_i  (ird_valid),
    .dwr_valid_i  (dwr_valid),
    .lock_held_i  (lock_held),
    .irq_pending_i((|u_irq.pend_q) || (|u_irq.ras_pend_q)),
    .sb_wr_valid_i(sb_wr_valid),
    .sb_wr_i      (sb_wr)
);

// requests that meet inside the store buffer
module eb_cover_sbuf
  import eb_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic       [NumPairs-1:0] discard_i,
    input logic       [NumPairs-1:0] commit_i,
    input logic       [NumPairs-1:0] flush_busy_i,
    input logic       [NumPairs-1:0] gather_valid_i,
    input logic       [NumPairs-1:0] lock_req_i,
    input line_addr_t [NumPairs-1:0] lock_line_i,
    input logic       [NumPairs-1:0] lock_held_i,
    input logic       [NumPairs-1:0] lock_defer_i,
    input logic       [NumPairs-1:0] res_valid_i,
    input logic       [NumPairs-1:0] refuse_i,
    input logic       [NumPairs-1:0] head_valid_i,
    input sb_head_t   [NumPairs-1:0] head_i
);

  logic discard_flush;
  logic commit_flush;
  logic lock_contended;
  logic refused_same_set;

  always_comb begin
    discard_flush = 1'b0;
    commit_flush = 1'b0;
    lock_contended = 1'b0;
    refused_same_set = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      discard_flush |= discard_i[p] && flush_busy_i[p];
      commit_flush |= commit_i[p] && flush_busy_i[p];
      for (int q = 0; q < NumPairs; q++) begin
        if (p != q) begin
          lock_contended |= lock_req_i[p] && lock_held_i[q] && (lock_line_i[p] == lock_line_i[q]);
          refused_same_set |= refuse_i[p] && refuse_i[q] && head_valid_i[p] && head_valid_i[q]
              && (head_i[p].addr[LineOffW+:SetW] == head_i[q].addr[LineOffW+:SetW]);
        end
      end
    end
  end

  `EB_COVER(MeetDiscardAndFlush_C, discard_flush)
  `EB_COVER(MeetCommitAndFlush_C, commit_flush)
  `EB_COVER(MeetTwoAtomicsOneLine_C, lock_contended)
  `EB_COVER(MeetLockDefersCommit_C, |lock_defer_i)
  `EB_COVER(MeetTwoRefusedOneSet_C, refused_same_set)
  `EB_COVER(SharedReservationHeld_C, |res_valid_i)

endmodule

bind eb_sbuf eb_cover_sbuf u_cover_sbuf (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .discard_i     (discard_i),
    .commit_i      (commit_i),
    .flush_busy_i  (flush_busy),
    .gather_valid_i(gather_valid_o),
    .lock_req_i    (lock_req_i),
    .lock_line_i   (lock_line_i),
    .lock_held_i   (lock_held_o),
    .lock_defer_i  (lock_defer_o),
    .res_valid_i   (res_valid_o),
    .refuse_i      (refuse_o),
    .head_valid_i  (head_valid_i),
    .head_i        (head_i)
);
