`include "eb_assert.svh"

module eb_sbuf
  import eb_pkg::*;
  import eb_sbuf_pkg::*;
(
    input logic clk_i,
    // reset also gates the ready outputs, so nothing is accepted while it is asserted
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // write port of each pair
    input  logic       [NumPairs-1:0] head_valid_i,
    input  sb_head_t   [NumPairs-1:0] head_i,
    input  logic       [NumPairs-1:0] perm_i,
    input  logic       [NumPairs-1:0] wr_valid_i,
    input  sb_wr_t     [NumPairs-1:0] wr_i,
    output logic       [NumPairs-1:0] wr_ready_o,
    output line_addr_t [NumPairs-1:0] wr_line_o,
    output epoch_t     [NumPairs-1:0] wr_epoch_o,
    output logic       [NumPairs-1:0] wr_ready_next_o,
    output line_addr_t [NumPairs-1:0] wr_line_next_o,
    output epoch_t     [NumPairs-1:0] wr_epoch_next_o,
    output logic       [NumPairs-1:0] refuse_o,
    output refuse_e    [NumPairs-1:0] refuse_reason_o,

    // gather registers
    input  logic   [NumPairs-1:0] flush_i,
    output logic   [NumPairs-1:0] gather_valid_o,
    output epoch_t [NumPairs-1:0] gather_epoch_o,

    // epoch outcome
    input logic   [NumPairs-1:0] commit_i,
    input epoch_t [NumPairs-1:0] commit_epoch_i,
    input logic   [NumPairs-1:0] discard_i,
    input logic   [NumPairs-1:0] active_i,

    // quota, by the case of the allocation in the cycle before use: none, own, another pair's
    input  logic       [NumPairs-1:0][2:0] may_alloc_i,
    input  logic       [NumPairs-1:0][2:0] may_borrow_i,
    output alloc_evt_t                     alloc_o,
    output free_evt_t                      free_o,

    // fwd lookups
    input  logic         fwd_lk_valid_i,
    input  fwd_lookup_t  fwd_lk_i,
    output logic         fwd_lk_ready_o,
    output logic         fwd_ov_valid_o,
    output fwd_overlay_t fwd_ov_o,
    input  logic         fwd_unpin_valid_i,
    input  trk_t         fwd_unpin_i,

    // drain
    output logic        [NumPairs-1:0] drain_avail_o,
    output drain_cand_t [NumPairs-1:0] drain_cand_o,
    input  logic                       drain_pick_valid_i,
    input  pair_t                      drain_pick_i,
    output logic                       drain_pick_ready_o,
    output logic                       drain_line_valid_o,
    output drain_line_t                drain_line_o,
    input  logic                       drain_line_ready_i,
    input  logic                       drain_free_valid_i,
    input  line_idx_t                  drain_free_i,
    output line_cnt_t   [NumPairs-1:0] undrained_o,

    // line locks and reservations of shared atomics
    input  logic       [NumPairs-1:0] lock_req_i,
    input  line_addr_t [NumPairs-1:0] lock_line_i,
    input  logic       [NumPairs-1:0] lock_release_i,
    output logic       [NumPairs-1:0] lock_held_o,
    input  logic       [NumPairs-1:0] res_set_i,
    input  line_addr_t [NumPairs-1:0] res_line_i,
    input  logic       [NumPairs-1:0] res_clear_i,
    output logic       [NumPairs-1:0] res_valid_o,
    output line_addr_t [NumPairs-1:0] res_line_o,
    output logic       [NumPairs-1:0] lock_defer_o,

    // ecc
    input  inj_cfg_t                inj_i,
    output logic                    inj_done_o,
    output err_evt_t                ecc_o,
    output logic     [NumPairs-1:0] ecc_uncorr_o,
    output logic     [NumPairs-1:0] ecc_fatal_o
);

  localparam int unsigned PickDepth = 2;
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCntW = $clog2(OutDepth + 2);

  line_t [NumLines-1:0] lines;
  logic [NumPairs-1:0] newest;
  alloc_req_t alloc_req;
  batch_t [NumPairs-1:0] commit_batch;
  logic pick_valid;
  line_idx_t pick_line;
  logic free_pend;
  set_t free_pend_set;
  logic drain_free_pinned;
  set_ways_t pin;
  set_ways_t pin_q;
  set_ways_t release_ways;
  set_ways_t front;
  logic free_valid;
  line_idx_t free_line;
  logic free_next_valid;
  set_t free_next_set;
  bank_wr_t [NumWays-1:0] bank_wr;
  alloc_req_t alloc_late;
  tag_wr_t tag_wr;

  // Commit and discard reach thousands of registers across the die, so the line state, gather
  // registers, banks, lookup and fwd take them from these registers, a cycle after the ports.
  // The per-pair counts, reservations and refusals still take them from the ports.
  logic [NumPairs-1:0] commit_q;
  epoch_t [NumPairs-1:0] commit_epoch_q;
  batch_t [NumPairs-1:0] commit_batch_q;
  logic [NumPairs-1:0] discard_q;

  // A write response frees a line a cycle after the port, because it reaches every line register.
  logic drain_free_valid_q;
  line_idx_t drain_free_q;

  // Pair activity and allocation permission are taken from registers too. The permission then
  // follows the allocation of the cycle before, and borrowing waits a cycle after a set-full
  // refusal, which may start a starvation that the quota has not seen.
  logic [NumPairs-1:0] active_q;
  logic [NumPairs-1:0][2:0] may_alloc_q;
  logic [NumPairs-1:0][2:0] may_borrow_q;
  logic alloc_last_q;
  pair_t alloc_last_pair_q;
  logic set_full_q;
  logic [NumPairs-1:0] may_alloc;
  logic [NumPairs-1:0] may_alloc_next;
  logic set_full_next;
  logic lk_alloc_ahead;
  pair_t lk_alloc_ahead_pair;
  logic lk_full_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      may_alloc_q <= '0;
      may_borrow_q <= '0;
      alloc_last_q <= 1'b0;
      alloc_last_pair_q <= '0;
      set_full_q <= 1'b0;
    end else begin
      active_q <= active_i;
      may_alloc_q <= may_alloc_i;
      may_borrow_q <= may_borrow_i;
      alloc_last_q <= alloc_o.valid;
      alloc_last_pair_q <= alloc_o.pair;
      set_full_q <= set_full_next;
    end
  end

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      logic [1:0] k;
      k = !alloc_last_q ? 2'd0 : (alloc_last_pair_q == pair_t'(p)) ? 2'd1 : 2'd2;
      may_alloc[p] = may_alloc_q[p][k] || (may_borrow_q[p][k] && !set_full_q);
    end
  end

  // The same permission one cycle ahead. A line shown on the write port is allocated in the
  // next cycle by this value and cannot be withdrawn. It is formed from registers alone and
  // counts an allocation or a held set-full refusal that a discard may still cancel, so it
  // never permits more than the registered permission of the next cycle.
  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      logic [1:0] k;
      k = !lk_alloc_ahead ? 2'd0 : (lk_alloc_ahead_pair == pair_t'(p)) ? 2'd1 : 2'd2;
      may_alloc_next[p] = may_alloc_i[p][k] || (may_borrow_i[p][k] && !lk_full_held);
    end
  end

  always_comb begin
    set_full_next = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      if (refuse_o[p] && (refuse_reason_o[p] == RefuseSetFull)) set_full_next = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q <= '0;
      commit_epoch_q <= '0;
      commit_batch_q <= '0;
      discard_q <= '0;
      drain_free_valid_q <= 1'b0;
      drain_free_q <= '0;
    end else begin
      commit_q <= commit_i;
      commit_epoch_q <= commit_epoch_i;
      commit_batch_q <= commit_batch;
      discard_q <= discard_i;
      drain_free_valid_q <= drain_free_valid_i;
      drain_free_q <= drain_free_i;
    end
  end

  // line state
  eb_sbuf_lines u_lines (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alloc_i            (alloc_req),
      .commit_i           (commit_q),
      .commit_epoch_i     (commit_epoch_q),
      .commit_batch_i     (commit_batch_q),
      .discard_i          (discard_q),
      .pick_valid_i       (pick_valid),
      .pick_line_i        (pick_line),
      .drain_free_valid_i (drain_free_valid_q),
      .drain_free_line_i  (drain_free_q),
      .drain_free_pinned_i(drain_free_pinned),
      .pin_i              (pin_q),
      .release_i          (release_ways),
      .front_i            (front),
      .free_valid_i       (free_valid),
      .free_line_i        (free_line),
      .bank_wr_i          (bank_wr),
      .lines_o            (lines),
      .newest_o           (newest),
      .alloc_late_o       (alloc_late),
      .tag_wr_o           (tag_wr)
  );

  // tag RAMs
  logic lk_tag_re;
  set_t lk_tag_set;
  tag_rd_t [NumWays-1:0] lk_tags;
  logic fwd_tag_re;
  set_t fwd_tag_set;
  tag_rd_t [NumWays-1:0] fwd_tags;
  tag_code_t [NumWays-1:0] wr_tag_flip;
  tag_code_t [NumWays-1:0] fwd_tag_flip;
  tag_err_t lk_wb_err;
  tag_err_t fwd_wb_err;

  eb_sbuf_tags u_tags (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_i      (tag_wr),
      .wr_flip_i (wr_tag_flip),
      .fwd_flip_i(fwd_tag_flip),
      .lines_i   (lines),
      .lk_re_i   (lk_tag_re),
      .lk_set_i  (lk_tag_set),
      .lk_o      (lk_tags),
      .lk_err_o  (lk_wb_err),
      .fwd_re_i  (fwd_tag_re),
      .fwd_set_i (fwd_tag_set),
      .fwd_o     (fwd_tags),
      .fwd_err_o (fwd_wb_err)
  );

  // a pin reaches the line state a cycle late, and the free picker spares its set in both cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pin_q <= '0;
    else pin_q <= pin;
  end

  // One set-indexed port of the line state serves the atomic unit's set reads and fwd, which
  // waits for a cycle while the atomic unit reads.
  logic atom_tag_req;
  set_t atom_tag_set;
  logic atom_state_re;
  set_t atom_state_set;
  set_t fwd_state_set;
  set_t state_set;
  line_t [NumWays-1:0] set_state;

  assign state_set = atom_state_re ? atom_state_set : fwd_state_set;
  for (genvar w = 0; w < NumWays; w++) begin : g_set_state
    assign set_state[w] = lines[line_index(state_set, way_t'(w))];
  end

  eb_sbuf_atom u_atom (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lock_req_i    (lock_req_i),
      .lock_line_i   (lock_line_i),
      .lock_release_i(lock_release_i),
      .lock_held_o   (lock_held_o),
      .res_set_i     (res_set_i),
      .res_line_i    (res_line_i),
      .res_clear_i   (res_clear_i),
      .res_valid_o   (res_valid_o),
      .res_line_o    (res_line_o),
      .tag_req_o     (atom_tag_req),
      .tag_set_o     (atom_tag_set),
      .tag_i         (lk_tags),
      .state_re_o    (atom_state_re),
      .state_set_o   (atom_state_set),
      .state_i       (set_state),
      .alloc_i       (alloc_req),
      .commit_i      (commit_i),
      .commit_epoch_i(commit_epoch_i),
      .late_alloc_i  (alloc_late),
      .late_commit_i (commit_q),
      .late_epoch_i  (commit_epoch_q),
      .late_discard_i(discard_q),
      .commit_defer_o(lock_defer_o)
  );

  // discard counts, and the head requests in their boundary register
  typedef struct packed {
    logic                    valid;
    disc_cnt_t               cnt;
    logic [AddrW-1:BeatOffW] addr;
    epoch_t                  epoch;
  } head_ent_t;

  disc_cnt_t [NumPairs-1:0] disc_cnt_q;
  head_ent_t [NumPairs-1:0] head_q;
  logic [NumPairs-1:0] req_valid;
  logic [NumPairs-1:0] req_quiet;
  sb_head_t [NumPairs-1:0] req;
  logic [NumPairs-1:0] beat_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disc_cnt_q <= '0;
      head_q <= '0;
    end else begin
      for (int p = 0; p < NumPairs; p++) begin
        if (discard_i[p]) disc_cnt_q[p] <= disc_cnt_q[p] + 1'b1;
        head_q[p] <= '{
            valid: head_valid_i[p],
            cnt: disc_cnt_q[p],
            addr: head_i[p].addr[AddrW-1:BeatOffW],
            epoch: head_i[p].epoch
        };
      end
    end
  end

  for (genvar p = 0; p < NumPairs; p++) begin : g_req
    assign req_quiet[p] = head_q[p].valid && (head_q[p].cnt == disc_cnt_q[p]);
    assign req_valid[p] = req_quiet[p] && !discard_i[p];
    assign req[p] = '{addr: {head_q[p].addr, BeatOffW'(0)}, epoch: head_q[p].epoch};
    assign beat_last[p] = wr_valid_i[p] &&
                          (wr_i[p].addr[LineOffW-1:BeatOffW] == BeatIdxW'(BeatsPerLine - 1));
  end

  // gather registers and flush queues
  logic [NumPairs-1:0] need;
  logic [NumPairs-1:0] need_quiet;
  logic [NumPairs-1:0] room;
  logic [NumPairs-1:0] steady;
  logic [NumPairs-1:0] inflight;
  logic [NumPairs-1:0] take_quiet;
  logic epoch_event;
  line_addr_t [NumPairs-1:0] take_line;
  epoch_t [NumPairs-1:0] take_epoch;
  logic [NumPairs-1:0] cancel;
  gather_t [NumPairs-1:0] swap;
  gather_t [NumPairs-1:0] swap_quiet;
  gather_t [NumPairs-1:0] gather;
  gather_t [NumPairs-1:0][FlushDepth-1:0] queue;
  logic [NumPairs-1:0] flush_pop;
  logic [NumPairs-1:0] flush_busy;

  assign epoch_event = (|commit_i) || (|discard_i);

  for (genvar p = 0; p < NumPairs; p++) begin : g_gather
    eb_sbuf_gather u_gather (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .wr_valid_i    (wr_valid_i[p]),
        .wr_i          (wr_i[p]),
        .wr_ready_o    (wr_ready_o[p]),
        .wr_line_o     (wr_line_o[p]),
        .wr_epoch_o    (wr_epoch_o[p]),
        .wr_ready_next_o(wr_ready_next_o[p]),
        .wr_line_next_o(wr_line_next_o[p]),
        .wr_epoch_next_o(wr_epoch_next_o[p]),
        .req_quiet_i   (req_quiet[p]),
        .req_i         (req[p]),
        .need_o        (need[p]),
        .need_quiet_o  (need_quiet[p]),
        .room_o        (room[p]),
        .steady_o      (steady[p]),
        .disc_cnt_i    (disc_cnt_q[p]),
        .flush_i       (flush_i[p]),
        .discard_i     (discard_i[p]),
        .late_discard_i(discard_q[p]),
        .epoch_event_i (epoch_event),
        .inflight_i    (inflight[p]),
        .swap_i        (swap[p]),
        .swap_quiet_i  (swap_quiet[p]),
        .take_quiet_i  (take_quiet[p]),
        .take_line_i   (take_line[p]),
        .take_epoch_i  (take_epoch[p]),
        .cancel_i      (cancel[p]),
        .gather_o      (gather[p]),
        .queue_o       (queue[p]),
        .pop_i         (flush_pop[p]),
        .gather_valid_o(gather_valid_o[p]),
        .gather_epoch_o(gather_epoch_o[p])
    );
  end

  // lookup and allocate
  tag_err_t lk_tag_err;
  tag_err_t fwd_tag_err;

  eb_sbuf_lookup u_lookup (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_valid_i     (PairSlots'(req_valid)),
      .wr_quiet_i     (PairSlots'(req_quiet)),
      .wr_i           (req),
      .need_i         (need),
      .need_quiet_i   (need_quiet),
      .room_i         (room),
      .steady_i       (steady),
      .perm_i         (perm_i),
      .disc_cnt_i     (disc_cnt_q),
      .inflight_o     (inflight),
      .swap_o         (swap),
      .swap_quiet_o   (swap_quiet),
      .head_valid_i   (head_valid_i),
      .head_i         (head_i),
      .beat_i         (wr_valid_i),
      .beat_last_i    (beat_last),
      .take_quiet_o   (take_quiet),
      .take_line_o    (take_line),
      .take_epoch_o   (take_epoch),
      .cancel_o       (cancel),
      .lines_i        (lines),
      .tag_re_o       (lk_tag_re),
      .tag_set_o      (lk_tag_set),
      .tag_i          (lk_tags),
      .stall_i        (atom_tag_req),
      .stall_set_i    (atom_tag_set),
      .tag_err_o      (lk_tag_err),
      .commit_i       (commit_i),
      .discard_i      (discard_i),
      .late_commit_i  (commit_q),
      .late_discard_i (discard_q),
      .active_i       (active_q),
      .may_alloc_i    (may_alloc),
      .may_alloc_next_i(may_alloc_next),
      .free_pend_i    (free_pend),
      .free_pend_set_i(free_pend_set),
      .free_next_i    (free_next_valid),
      .free_next_set_i(free_next_set),
      .alloc_req_o    (alloc_req),
      .alloc_o        (alloc_o),
      .alloc_ahead_o  (lk_alloc_ahead),
      .alloc_ahead_pair_o(lk_alloc_ahead_pair),
      .full_held_o    (lk_full_held),
      .front_o        (front),
      .refuse_o       (refuse_o),
      .refuse_reason_o(refuse_reason_o)
  );

  // drain order and frees
  logic drain_pop;

  eb_sbuf_order u_order (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lines_i         (lines),
      .alloc_i         (alloc_o),
      .span_wr_i       (bank_wr),
      .commit_i        (commit_i),
      .commit_epoch_i  (commit_epoch_i),
      .discard_i       (discard_q),
      .commit_batch_o  (commit_batch),
      .pick_valid_o    (pick_valid),
      .pick_line_o     (pick_line),
      .drain_avail_o   (drain_avail_o),
      .drain_cand_o    (drain_cand_o),
      .drain_pop_i     (drain_pop),
      .drain_pop_pair_i(drain_pick_i),
      .pin_valid_i     (pin.valid),
      .pin_set_i       (pin.set),
      .pin_late_valid_i(pin_q.valid),
      .pin_late_set_i  (pin_q.set),
      .free_valid_o    (free_valid),
      .free_line_o     (free_line),
      .free_o          (free_o),
      .free_pend_o     (free_pend),
      .free_pend_set_o (free_pend_set),
      .free_next_o     (free_next_valid),
      .free_next_set_o (free_next_set),
      .undrained_o     (undrained_o)
  );

  // fwd overlay
  logic [NumWays-1:0] fwd_req;
  set_t fwd_set;
  tag_t fwd_tag;
  logic [NumWays-1:0] fwd_gnt;
  bank_rd_t [NumWays-1:0] bank_rd;
  pair_t [NumWays-1:0] fwd_owner;
  way_mask_t fwd_settled;

  eb_sbuf_fwd u_fwd (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .fwd_lk_valid_i     (fwd_lk_valid_i),
      .fwd_lk_i           (fwd_lk_i),
      .fwd_lk_ready_o     (fwd_lk_ready_o),
      .fwd_ov_valid_o     (fwd_ov_valid_o),
      .fwd_ov_o           (fwd_ov_o),
      .fwd_unpin_valid_i  (fwd_unpin_valid_i),
      .fwd_unpin_i        (fwd_unpin_i),
      .state_set_o        (fwd_state_set),
      .state_i            (set_state),
      .state_busy_i       (atom_state_re),
      .newest_i           (newest),
      .commit_i           (commit_q),
      .commit_epoch_i     (commit_epoch_q),
      .discard_i          (discard_q),
      .gather_i           (gather),
      .queue_i            (queue),
      .tag_re_o           (fwd_tag_re),
      .tag_set_o          (fwd_tag_set),
      .tag_i              (fwd_tags),
      .tag_err_o          (fwd_tag_err),
      .bank_req_o         (fwd_req),
      .bank_set_o         (fwd_set),
      .bank_tag_o         (fwd_tag),
      .bank_gnt_i         (fwd_gnt),
      .bank_rd_i          (bank_rd),
      .way_owner_o        (fwd_owner),
      .way_settled_o      (fwd_settled),
      .pin_o              (pin),
      .release_o          (release_ways),
      .drain_free_valid_i (drain_free_valid_q),
      .drain_free_line_i  (drain_free_q),
      .drain_free_pinned_o(drain_free_pinned)
  );

  // drain line reads, in pick order
  typedef struct packed {
    pair_t       pair;
    drain_cand_t cand;
  } pick_ent_t;

  pick_ent_t [PickDepth-1:0] pick_q;
  logic [$clog2(PickDepth+1)-1:0] pick_cnt_q;
  drain_line_t [OutDepth-1:0] out_q;
  logic [OutCntW-1:0] out_cnt_q;
  logic drain_rd_q;
  pick_ent_t drain_rd_ent_q;
  logic [NumWays-1:0] drain_req;
  logic [NumWays-1:0] drain_gnt;
  set_t drain_set;
  logic drain_issue;
  logic out_pop;
  logic out_push;

  assign drain_pick_ready_o = rst_ni && pick_cnt_q < ($clog2(PickDepth + 1))'(PickDepth);

  drain_cand_t pick_cand;
  always_comb begin
    pick_cand = '0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == drain_pick_i) pick_cand = drain_cand_o[p];
    end
  end
  assign drain_pop = drain_pick_valid_i && drain_pick_ready_o;
  assign drain_set = pick_q[0].cand.line[LineIdxW-1:WayW];
  assign drain_issue = |drain_gnt;
  assign out_pop = drain_line_valid_o && drain_line_ready_i;
  assign out_push = drain_rd_q;

  // the address and span come from the word read, so a bad meta word loses the whole line
  // verilator lint_off UNUSEDSIGNAL
  bank_rd_t drain_rd;
  // verilator lint_on UNUSEDSIGNAL
  logic [MaskWord:0] drain_uncorr;
  assign drain_rd = bank_rd[drain_rd_ent_q.cand.line[WayW-1:0]];
  always_comb begin
    drain_uncorr = drain_rd.ecc.uncorr_words[MaskWord:0];
    drain_uncorr[MaskWord] = drain_rd.ecc.uncorr_words[MaskWord] ||
        drain_rd.ecc.uncorr_words[MetaWord];
  end


  always_comb begin
    drain_req = '0;
    if ((pick_cnt_q != '0) && (out_cnt_q + OutCntW'(drain_rd_q) < OutCntW'(OutDepth))) begin
      drain_req[pick_q[0].cand.line[WayW-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= '0;
      pick_cnt_q <= '0;
      out_q <= '0;
      out_cnt_q <= '0;
      drain_rd_q <= 1'b0;
      drain_rd_ent_q <= '0;
    end else begin
      pick_ent_t [PickDepth-1:0] pick_n;
      logic [$clog2(PickDepth+1)-1:0] pick_cnt_n;
      drain_line_t [OutDepth-1:0] out_n;
      logic [OutCntW-1:0] out_cnt_n;
      pick_n = pick_q;
      pick_cnt_n = pick_cnt_q;
      if (drain_issue) begin
        for (int i = 0; i < PickDepth - 1; i++) pick_n[i] = pick_q[i+1];
        pick_cnt_n = pick_cnt_n - 1'b1;
      end
      if (drain_pop) begin
        pick_n[pick_cnt_n] = '{pair: drain_pick_i, cand: pick_cand};
        pick_cnt_n = pick_cnt_n + 1'b1;
      end
      pick_q <= pick_n;
      pick_cnt_q <= pick_cnt_n;
      drain_rd_q <= drain_issue;
      drain_rd_ent_q <= pick_q[0];

      out_n = out_q;
      out_cnt_n = out_cnt_q;
      if (out_pop) begin
        for (int i = 0; i < OutDepth - 1; i++) out_n[i] = out_q[i+1];
        out_cnt_n = out_cnt_n - 1'b1;
      end
      if (out_push) begin
        out_n[out_cnt_n] = '{
            line: drain_rd_ent_q.cand.line,
            pair: drain_rd_ent_q.pair,
            addr: {drain_rd.meta.tag, drain_rd.set},
            first: drain_rd.meta.first,
            last: drain_rd.meta.last,
            data: drain_rd.img.data,
            mask: drain_rd.img.mask,
            uncorr: drain_uncorr
        };
        out_cnt_n = out_cnt_n + 1'b1;
      end
      out_q <= out_n;
      out_cnt_q <= out_cnt_n;
    end
  end

  assign drain_line_valid_o = out_cnt_q != '0;
  assign drain_line_o = out_q[0];

  // way banks
  logic [NumWays-1:0] bank_write;
  logic [NumWays-1:0][BankW-1:0] inj_flip;
  logic [NumWays-1:0][NumPairs-1:0] bank_pop;
  logic [NumWays-1:0][NumPairs-1:0] bank_busy;

  for (genvar b = 0; b < NumWays; b++) begin : g_bank
    logic [NumPairs-1:0] flush_req;
    gather_t [NumPairs-1:0] flush_head;
    for (genvar p = 0; p < NumPairs; p++) begin : g_head
      assign flush_head[p] = queue[p][0];
      assign flush_req[p]  = queue[p][0].valid && (queue[p][0].way == way_t'(b));
    end

    eb_sbuf_bank u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_req_i (flush_req),
        .flush_ent_i (flush_head),
        .flush_pop_o (bank_pop[b]),
        .flush_busy_o(bank_busy[b]),
        .discard_i   (discard_q),
        .drain_req_i (drain_req[b]),
        .drain_set_i (drain_set),
        .drain_gnt_o (drain_gnt[b]),
        .fwd_req_i   (fwd_req[b]),
        .fwd_set_i   (fwd_set),
        .fwd_tag_i   (fwd_tag),
        .fwd_gnt_o   (fwd_gnt[b]),
        .write_o     (bank_write[b]),
        .inj_flip_i  (inj_flip[b]),
        .bank_wr_o   (bank_wr[b]),
        .rd_o        (bank_rd[b])
    );
  end

  always_comb begin
    flush_pop  = '0;
    flush_busy = '0;
    for (int b = 0; b < NumWays; b++) begin
      flush_pop  = flush_pop | bank_pop[b];
      flush_busy = flush_busy | bank_busy[b];
    end
  end

  // error injection and ecc reports
  eb_sbuf_ecc u_ecc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .inj_i         (inj_i),
      .bank_write_i  (bank_write),
      .tag_wr_valid_i(tag_wr.valid),
      .tag_wr_way_i  (tag_wr.way),
      .inj_flip_o    (inj_flip),
      .wr_tag_flip_o (wr_tag_flip),
      .fwd_tag_flip_o(fwd_tag_flip),
      .inj_done_o    (inj_done_o),
      .bank_rd_i     (bank_rd),
      .drain_pair_i  (drain_rd_ent_q.pair),
      .fwd_settled_i (fwd_settled),
      .fwd_owner_i   (fwd_owner),
      .lk_tag_err_i  (lk_tag_err),
      .fwd_tag_err_i (fwd_tag_err),
      .lk_wb_err_i   (lk_wb_err),
      .fwd_wb_err_i  (fwd_wb_err),
      .ecc_o         (ecc_o),
      .ecc_uncorr_o  (ecc_uncorr_o),
      .ecc_fatal_o   (ecc_fatal_o)
  );

  // a drain read waits for at most a write-back and one turn of each other source
  localparam int unsigned DrainWaitMax = 6;
  logic [2:0] drain_wait_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) drain_wait_q <= '0;
    else if ((drain_req == '0) || drain_issue) drain_wait_q <= '0;
    else drain_wait_q <= drain_wait_q + 1'b1;
  end

  `EB_ASSERT(DrainNotStarved, drain_wait_q < 3'(DrainWaitMax))
  // the per-pair counts take a commit at the port and a discard a cycle late, so a commit may
  // not follow its pair's discard in the next cycle
  `EB_ASSERT(NoCommitAfterDiscard, (discard_q & commit_i) == '0)
  `EB_ASSERT(PickQueueBound, pick_cnt_q <= ($clog2(PickDepth + 1))'(PickDepth))
  `EB_ASSERT(OutQueueBound, out_cnt_q <= OutCntW'(OutDepth))
  `EB_ASSERT(
      DrainDataInOrder,
      drain_rd_q |-> bank_rd[drain_rd_ent_q.cand.line[WayW-1:0]].valid && (bank_rd[drain_rd_ent_q.cand.line[WayW-1:0]].src == SrcDrain))
  `EB_ASSERT(LineHeld, drain_line_valid_o && !drain_line_ready_i |=> drain_line_valid_o && $stable
                       (drain_line_o))
  `EB_ASSERT_KNOWN(WrReadyKnown, wr_ready_o)
  `EB_ASSERT_KNOWN(AllocKnown, alloc_o.valid)
  `EB_ASSERT(QuotaSeenAhead, 1'b1 |=> ($past(may_alloc_next) & ~may_alloc) == '0)
  `EB_ASSERT_KNOWN(FreeKnown, free_o.valid)

endmodule
