`include "eb_assert.svh"

module eb_sbuf_lookup
  import eb_pkg::*;
  import eb_sbuf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // head requests from the boundary register
    input  logic      [PairSlots-1:0] wr_valid_i,
    input  logic      [PairSlots-1:0] wr_quiet_i,
    input  sb_head_t  [ NumPairs-1:0] wr_i,
    input  logic      [ NumPairs-1:0] need_i,
    input  logic      [ NumPairs-1:0] need_quiet_i,
    input  logic      [ NumPairs-1:0] room_i,
    input  logic      [ NumPairs-1:0] steady_i,
    input  logic      [ NumPairs-1:0] perm_i,
    input  disc_cnt_t [ NumPairs-1:0] disc_cnt_i,
    output logic      [ NumPairs-1:0] inflight_o,
    output gather_t   [ NumPairs-1:0] swap_o,
    output gather_t   [ NumPairs-1:0] swap_quiet_o,

    // head requests of this cycle, which take a held result in the next cycle, and the take of
    // the write port unless a commit or discard arrives at the ports
    input  logic       [NumPairs-1:0] head_valid_i,
    input  sb_head_t   [NumPairs-1:0] head_i,
    input  logic       [NumPairs-1:0] beat_i,
    input  logic       [NumPairs-1:0] beat_last_i,
    output logic       [NumPairs-1:0] take_quiet_o,
    output line_addr_t [NumPairs-1:0] take_line_o,
    output epoch_t     [NumPairs-1:0] take_epoch_o,
    output logic       [NumPairs-1:0] cancel_o,

    input line_t [NumLines-1:0] lines_i,

    // tag RAM of the lookup, lent to the atomic unit's set reads
    output logic                   tag_re_o,
    output set_t                   tag_set_o,
    input  tag_rd_t  [NumWays-1:0] tag_i,
    input  logic                   stall_i,
    input  set_t                   stall_set_i,
    output tag_err_t               tag_err_o,

    input logic [NumPairs-1:0] commit_i,
    input logic [NumPairs-1:0] discard_i,
    input logic [NumPairs-1:0] late_commit_i,
    input logic [NumPairs-1:0] late_discard_i,
    input logic [NumPairs-1:0] active_i,
    input logic [NumPairs-1:0] may_alloc_i,
    input logic [NumPairs-1:0] may_alloc_next_i,
    input logic                free_pend_i,
    input set_t                free_pend_set_i,
    input logic                free_next_i,
    input set_t                free_next_set_i,

    output alloc_req_t                alloc_req_o,
    output alloc_evt_t                alloc_o,
    output logic                      alloc_ahead_o,
    output pair_t                     alloc_ahead_pair_o,
    output logic                      full_held_o,
    output set_ways_t                 front_o,
    output logic       [NumPairs-1:0] refuse_o,
    output refuse_e    [NumPairs-1:0] refuse_reason_o
);

  lk_req_t l1_q;
  lk_dec_t l3_q;
  lk_dec_t l3_d;
  set_t l2_set;
  logic [NumPairs-1:0] inflight_q;
  logic [NumPairs-1:0] inflight_d;
  logic [NumPairs-1:0] refused;
  logic [NumPairs-1:0] active_q;
  pair_t rr_ptr_q;

  logic any_epoch_event;
  logic port_epoch_event;
  logic active_change;
  logic global_change;
  line_addr_t [NumPairs-1:0] wr_line;
  epoch_t [NumPairs-1:0] wr_epoch;

  // the allocation of the previous cycle reaches lines_i one cycle late
  logic alloc_late_q;
  set_t alloc_late_set_q;

  // A free in the set of the deciding lookup is compared a cycle early, from the free picker's
  // search, to keep the picker's set register off alloc_o.
  logic l3_free_q;

  // The line state takes commits and discards a cycle after the ports, so the lookup goes by the
  // late copies. Refusals alone are also cleared at the port, so that refuse_o falls as before.
  assign any_epoch_event = (|late_commit_i) || (|late_discard_i);
  assign port_epoch_event = (|commit_i) || (|discard_i);
  assign active_change = active_i != active_q;
  assign global_change = any_epoch_event || active_change;

  for (genvar p = 0; p < NumPairs; p++) begin : g_wr
    assign wr_line[p]  = wr_i[p].addr[AddrW-1:LineOffW];
    assign wr_epoch[p] = wr_i[p].epoch;
  end

  // held results and lookaheads
  logic [NumPairs-1:0] hold_valid;
  logic [NumPairs-1:0] hold_wait;
  logic [NumPairs-1:0] ahead_wait;
  logic ahead_valid;
  lk_req_t ahead;
  logic [NumPairs-1:0] take_ready;
  line_addr_t [NumPairs-1:0] take_line;
  epoch_t [NumPairs-1:0] take_epoch;
  logic [NumPairs-1:0] take_pend;
  logic [NumPairs-1:0] take_live;
  logic [NumPairs-1:0] take_allocs;
  logic [NumPairs-1:0] take_allocs_ahead;
  logic take_alloc;
  alloc_req_t take_req;
  gather_t [NumPairs-1:0] take_swap;

  // First stage check of a speculative read. A read made for an arriving head goes on only if
  // the registered copy of that head still needs a line, and a lookahead whose line the head
  // now asks for becomes that head's lookup.
  logic [NumPairs-1:0] l1_head;
  logic l1_keep;
  logic l1_convert;

  for (genvar p = 0; p < NumPairs; p++) begin : g_l1_head
    assign l1_head[p] = l1_q.valid && (l1_q.pair == pair_t'(p)) && need_i[p] &&
                        (wr_line[p] == {l1_q.tag, l1_q.set}) && (wr_epoch[p] == l1_q.epoch) &&
                        (l1_q.cnt == disc_cnt_i[p]) && !inflight_q[p] && !refused[p] &&
                        !late_discard_i[p] && !hold_wait[p];
  end

  assign l1_keep = (|l1_head) && (l1_q.ahead || !pair_bit(ahead_wait, l1_q.pair));
  assign l1_convert = l1_keep && l1_q.ahead;

  // The write port's take is formed again from copies of its terms as if no commit or discard
  // arrived at the ports in this cycle. Such an event stops every take, so the port's next state
  // applies it last and the epoch inputs stay off the compares and the turn.
  logic [NumPairs-1:0] hold_wait_quiet;
  logic [NumPairs-1:0] ahead_wait_quiet;
  logic [NumPairs-1:0] l1_head_quiet;
  logic l1_keep_quiet;

  for (genvar p = 0; p < NumPairs; p++) begin : g_l1_quiet
    assign l1_head_quiet[p] = l1_q.valid && (l1_q.pair == pair_t'(p)) && need_quiet_i[p] &&
                              (wr_line[p] == {l1_q.tag, l1_q.set}) &&
                              (wr_epoch[p] == l1_q.epoch) && (l1_q.cnt == disc_cnt_i[p]) &&
                              !inflight_q[p] && !refused[p] && !late_discard_i[p] &&
                              !hold_wait_quiet[p];
  end

  assign l1_keep_quiet = (|l1_head_quiet) && (l1_q.ahead || !pair_bit(ahead_wait_quiet, l1_q.pair));

  // requests waiting in the boundary register come first
  logic [NumPairs-1:0] wait_req;
  logic wait_valid;
  pair_t wait_pair;
  lk_req_t wait_ent;

  assign wait_req = need_i & ~inflight_q & ~refused & ~late_discard_i & ~hold_wait &
                    ~ahead_wait & ~(l1_keep ? l1_head : '0);
  logic [NumPairs-1:0] wait_req_quiet;
  assign wait_req_quiet = need_quiet_i & ~inflight_q & ~refused & ~late_discard_i &
                          ~hold_wait_quiet & ~ahead_wait_quiet &
                          ~(l1_keep_quiet ? l1_head_quiet : '0);

  assign wait_valid = (|wait_req) && !stall_i;
  assign wait_pair = rr_pair(wait_req, rr_ptr_q);

  always_comb begin
    wait_ent = '0;
    wait_ent.valid = 1'b1;
    wait_ent.pair = wait_pair;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == wait_pair) begin
        wait_ent.set   = wr_line[p][SetW-1:0];
        wait_ent.tag   = wr_line[p][LineAddrW-1-:TagW];
        wait_ent.epoch = wr_epoch[p];
        wait_ent.cnt   = disc_cnt_i[p];
      end
    end
  end

  // The pair whose beat was taken in the last cycle presents its next AW now, and its tag read
  // is made from the arriving address under a select held in registers. A pair that has written
  // more than one beat into its line gets no turn, because its next AW most likely stays in the
  // line and a read for it would take the slot its lookahead needs.
  logic [NumPairs-1:0] streaming_q;
  logic [NumPairs-1:0] multi_q;
  logic [NumPairs-1:0] arrive_beat;
  logic arrive_turn_valid_q;
  pair_t arrive_turn_q;
  logic arrive_valid;
  lk_req_t arrive_ent;

  assign arrive_beat = beat_i & ~streaming_q;
  assign arrive_valid = arrive_turn_valid_q && !stall_i && !(|wait_req) && !pair_bit(
      inflight_q, arrive_turn_q
  ) && !pair_bit(
      refused, arrive_turn_q
  ) && !pair_bit(
      hold_valid, arrive_turn_q
  );

  always_comb begin
    arrive_ent = '0;
    arrive_ent.valid = 1'b1;
    arrive_ent.arrive = 1'b1;
    arrive_ent.pair = arrive_turn_q;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == arrive_turn_q) begin
        arrive_ent.set   = head_i[p].addr[LineOffW+:SetW];
        arrive_ent.tag   = head_i[p].addr[AddrW-1-:TagW];
        arrive_ent.epoch = head_i[p].epoch;
        arrive_ent.cnt   = disc_cnt_i[p];
      end
    end
  end

  // Every select of the tag address is a register. Only the address bits of the arriving head
  // come from an input.
  assign tag_re_o = rst_ni && (stall_i || wait_valid || arrive_valid || ahead_valid);
  assign tag_set_o = stall_i ? stall_set_i :
                     wait_valid ? wait_ent.set : arrive_valid ? arrive_ent.set : ahead.set;

  // set view and decision
  logic alloc_quiet;
  set_t alloc_quiet_set;
  logic l3_present_quiet;
  logic l3_dirty_quiet;

  eb_sbuf_lookup_view u_view (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .req_i             (l1_q),
      .req_valid_i       (l1_q.valid && (!l1_q.arrive || l1_keep)),
      .req_ahead_i       (l1_q.ahead && !l1_convert),
      .tag_i             (tag_i),
      .lines_i           (lines_i),
      .tag_err_o         (tag_err_o),
      .alloc_valid_i     (alloc_req_o.valid),
      .alloc_set_i       (alloc_req_o.set),
      .alloc_quiet_valid_i(alloc_quiet),
      .alloc_quiet_set_i (alloc_quiet_set),
      .alloc_late_valid_i(alloc_late_q),
      .alloc_late_set_i  (alloc_late_set_q),
      .epoch_event_i     (any_epoch_event),
      .free_valid_i      (free_pend_i),
      .free_set_i        (free_pend_set_i),
      .wr_valid_i        (wr_valid_i),
      .wr_quiet_i        (wr_quiet_i),
      .wr_line_i         (wr_line),
      .active_i          (active_i),
      .may_alloc_i       (may_alloc_i),
      .view_set_o        (l2_set),
      .dec_o             (l3_d),
      .present_quiet_o   (l3_present_quiet),
      .dirty_quiet_o     (l3_dirty_quiet)
  );

  // apply, unless the set changed under the request or the request moved on
  beat_idx_t l3_wr_beat;
  epoch_t l3_wr_epoch;
  logic l3_wr_valid;
  logic l3_fresh;
  logic l3_wr_valid_quiet;
  logic l3_fresh_quiet;
  logic l3_live;
  logic l3_apply;
  logic l3_alloc;

  always_comb begin
    l3_wr_beat  = '0;
    l3_wr_epoch = '0;
    l3_wr_valid = 1'b0;
    l3_fresh    = 1'b0;
    l3_wr_valid_quiet = 1'b0;
    l3_fresh_quiet = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == l3_q.pair) begin
        l3_wr_beat  = wr_i[p].addr[LineOffW-1:BeatOffW];
        l3_wr_epoch = wr_epoch[p];
        l3_wr_valid = wr_valid_i[p];
        l3_fresh    = (l3_q.cnt == disc_cnt_i[p]) && !discard_i[p];
        l3_wr_valid_quiet = wr_quiet_i[p];
        l3_fresh_quiet = l3_q.cnt == disc_cnt_i[p];
      end
    end
  end

  // commits, discards and quota arrive late, so they gate the result last
  logic l3_settled;
  logic [NumPairs-1:0] go_d;
  logic [NumPairs-1:0] go_q;
  logic [NumPairs-1:0] l3_take;

  assign l3_settled = l3_q.valid && !l3_q.ahead && !l3_q.dirty && l3_q.present && !l3_free_q &&
                      l3_fresh;
  assign l3_live = l3_settled && l3_wr_valid && (l3_wr_epoch == l3_q.epoch) && !any_epoch_event;

  // A hit or an allocation is chosen in the cycle before it is applied, while its head request
  // waits in the boundary register, so the write port shows the new line in the cycle of the
  // swap. The capture unit may accept a beat for that line on the strength of the port's next
  // state, so quota and permission are final here. Only a discard of the pair stops the swap.
  logic [NumPairs-1:0] go_quiet;
  logic [NumPairs-1:0] take_ready_quiet;
  logic [NumPairs-1:0] l3_take_quiet;

  for (genvar p = 0; p < NumPairs; p++) begin : g_go
    assign go_d[p] = l3_d.valid && !l3_d.ahead && !l3_d.dirty && l3_d.present &&
                     (l3_d.pair == pair_t'(p)) && (l3_d.dec != DecRefuse) &&
                     ((l3_d.dec != DecAlloc) || may_alloc_next_i[p]) &&
                     !(free_next_i && (free_next_set_i == l2_set)) &&
                     (l3_d.cnt == disc_cnt_i[p]) && !discard_i[p] && perm_i[p] &&
                     wr_valid_i[p] && (wr_line[p] == {l3_d.tag, l3_d.set}) &&
                     (wr_epoch[p] == l3_d.epoch) && !port_epoch_event;
    assign go_quiet[p] = l3_d.valid && !l3_d.ahead && !l3_dirty_quiet && l3_present_quiet &&
                         (l3_d.pair == pair_t'(p)) && (l3_d.dec != DecRefuse) &&
                         ((l3_d.dec != DecAlloc) || may_alloc_next_i[p]) &&
                         !(free_next_i && (free_next_set_i == l2_set)) &&
                         (l3_d.cnt == disc_cnt_i[p]) && perm_i[p] && wr_quiet_i[p] &&
                         (wr_line[p] == {l3_d.tag, l3_d.set}) && (wr_epoch[p] == l3_d.epoch);
    assign l3_take[p] = go_q[p] && l3_q.valid && (l3_q.pair == pair_t'(p)) && l3_fresh;
    assign l3_take_quiet[p] = go_q[p] && l3_q.valid && (l3_q.pair == pair_t'(p)) &&
                              (l3_q.cnt == disc_cnt_i[p]);
    assign take_quiet_o[p] = take_ready_quiet[p] || go_quiet[p];
    assign take_line_o[p] = go_quiet[p] ? {l3_d.tag, l3_d.set} : take_line[p];
    assign take_epoch_o[p] = go_quiet[p] ? l3_d.epoch : take_epoch[p];
    assign cancel_o[p] = (take_pend[p] && !take_live[p]) || (go_q[p] && !l3_take[p]);
  end

  // allocation and refusal of this cycle for the quiet take
  gather_t [NumPairs-1:0] take_swap_quiet;
  logic front_quiet;

  always_comb begin
    alloc_quiet = 1'b0;
    alloc_quiet_set = l3_q.set;
    for (int p = 0; p < NumPairs; p++) begin
      if (take_swap_quiet[p].valid && !take_swap_quiet[p].rmw) begin
        alloc_quiet = 1'b1;
        alloc_quiet_set = take_swap_quiet[p].set;
      end
    end
    if ((|l3_take_quiet) && (l3_q.dec == DecAlloc)) begin
      alloc_quiet = 1'b1;
      alloc_quiet_set = l3_q.set;
    end
  end

  assign front_quiet = l3_q.valid && !l3_q.ahead && !l3_q.dirty && l3_q.present && !l3_free_q &&
                       l3_fresh_quiet && l3_wr_valid_quiet && (l3_wr_epoch == l3_q.epoch) &&
                       !any_epoch_event && (l3_q.dec == DecRefuse) &&
                       (l3_q.reason != RefuseQuota);

  // The allocation of this cycle from registers alone, as if no discard stopped it. The quota
  // view of the next cycle is formed from it to keep the discard inputs off the port's next state.
  always_comb begin
    alloc_ahead_o = (|go_q) && (l3_q.dec == DecAlloc);
    alloc_ahead_pair_o = l3_q.pair;
    for (int p = 0; p < NumPairs; p++) begin
      if (!alloc_ahead_o && take_allocs_ahead[p]) begin
        alloc_ahead_o = 1'b1;
        alloc_ahead_pair_o = pair_t'(p);
      end
    end
  end

  assign l3_apply   = |l3_take;
  assign l3_alloc   = l3_apply && (l3_q.dec == DecAlloc);
  assign take_alloc = |take_allocs;

  eb_sbuf_lookup_held u_held (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .head_valid_i      (head_valid_i),
      .head_i            (head_i),
      .wr_valid_i        (wr_valid_i[NumPairs-1:0]),
      .wr_line_i         (wr_line),
      .wr_epoch_i        (wr_epoch),
      .wr_quiet_i        (wr_quiet_i[NumPairs-1:0]),
      .room_i            (room_i),
      .steady_i          (steady_i),
      .perm_i            (perm_i),
      .beat_last_i       (beat_last_i),
      .disc_cnt_i        (disc_cnt_i),
      .discard_i         (discard_i),
      .late_discard_i    (late_discard_i),
      .may_alloc_i       (may_alloc_i),
      .may_alloc_next_i  (may_alloc_next_i),
      .inflight_i        (inflight_q),
      .refused_i         (refused),
      .wait_req_i        (wait_req),
      .wait_valid_i      (wait_valid),
      .wait_pair_i       (wait_pair),
      .convert_i         (l1_convert),
      .convert_pair_i    (l1_q.pair),
      .next_i            (l3_d),
      .dec_i             (l3_q),
      .dec_fresh_i       (l3_fresh),
      .dec_take_i        (l3_take),
      .alloc_valid_i     (alloc_req_o.valid),
      .alloc_set_i       (alloc_req_o.set),
      .front_valid_i     (front_o.valid),
      .front_set_i       (front_o.set),
      .free_valid_i      (free_pend_i),
      .free_set_i        (free_pend_set_i),
      .free_next_i       (free_next_i),
      .free_next_set_i   (free_next_set_i),
      .global_change_i   (global_change),
      .port_epoch_event_i(port_epoch_event),
      .wait_req_quiet_i  (wait_req_quiet),
      .alloc_quiet_valid_i(alloc_quiet),
      .alloc_quiet_set_i (alloc_quiet_set),
      .front_quiet_valid_i(front_quiet),
      .front_quiet_set_i (l3_q.set),
      .next_dirty_quiet_i(l3_dirty_quiet),
      .ahead_slot_i      (!stall_i && !(|wait_req) && !arrive_valid),
      .ahead_valid_o     (ahead_valid),
      .ahead_o           (ahead),
      .ahead_wait_o      (ahead_wait),
      .hold_valid_o      (hold_valid),
      .hold_wait_o       (hold_wait),
      .ahead_wait_quiet_o(ahead_wait_quiet),
      .hold_wait_quiet_o (hold_wait_quiet),
      .take_ready_o      (take_ready),
      .take_ready_quiet_o(take_ready_quiet),
      .take_line_o       (take_line),
      .take_epoch_o      (take_epoch),
      .take_pend_o       (take_pend),
      .take_live_o       (take_live),
      .take_allocs_o     (take_allocs),
      .take_allocs_ahead_o(take_allocs_ahead),
      .take_req_o        (take_req),
      .take_swap_o       (take_swap),
      .take_swap_quiet_o (take_swap_quiet)
  );

  always_comb begin
    front_o = '0;
    if (l3_live && (l3_q.dec == DecRefuse) && (l3_q.reason != RefuseQuota)) begin
      front_o = '{valid: 1'b1, set: l3_q.set, ways: l3_q.blocking};
    end
  end

  always_comb begin
    alloc_req_o = '0;
    alloc_o = '0;
    swap_o = take_swap;
    if (l3_alloc) begin
      alloc_req_o = '{
          valid: 1'b1,
          pair: l3_q.pair,
          set: l3_q.set,
          way: l3_q.way,
          tag: l3_q.tag,
          epoch: l3_q.epoch,
          same: l3_q.same,
          beat: l3_wr_beat
      };
    end else if (take_alloc) begin
      alloc_req_o = take_req;
    end
    // the event for quota is formed from the one-hot take, off the request's own mux
    alloc_o.valid = l3_alloc;
    alloc_o.pair  = l3_q.pair;
    alloc_o.epoch = l3_q.epoch;
    for (int p = 0; p < NumPairs; p++) begin
      if (!l3_alloc && take_allocs[p]) begin
        alloc_o = '{valid: 1'b1, pair: pair_t'(p), epoch: take_swap[p].epoch};
      end
    end
    for (int p = 0; p < NumPairs; p++) begin
      if (l3_take[p]) begin
        swap_o[p].valid = 1'b1;
        swap_o[p].set   = l3_q.set;
        swap_o[p].way   = l3_q.way;
        swap_o[p].tag   = l3_q.tag;
        swap_o[p].epoch = l3_q.epoch;
        swap_o[p].rmw   = l3_q.dec == DecHit;
        swap_o[p].first = '1;
        swap_o[p].last  = '0;
      end
    end
  end

  always_comb begin
    swap_quiet_o = take_swap_quiet;
    for (int p = 0; p < NumPairs; p++) begin
      if (l3_take_quiet[p]) begin
        swap_quiet_o[p].valid = 1'b1;
        swap_quiet_o[p].set   = l3_q.set;
        swap_quiet_o[p].way   = l3_q.way;
        swap_quiet_o[p].tag   = l3_q.tag;
        swap_quiet_o[p].epoch = l3_q.epoch;
        swap_quiet_o[p].rmw   = l3_q.dec == DecHit;
        swap_quiet_o[p].first = '1;
        swap_quiet_o[p].last  = '0;
      end
    end
  end

  // refusals
  eb_sbuf_lookup_refuse u_refuse (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .wr_valid_i        (wr_valid_i[NumPairs-1:0]),
      .wr_line_i         (wr_line),
      .wr_epoch_i        (wr_epoch),
      .refuse_i          (l3_live && !port_epoch_event && (l3_q.dec == DecRefuse)),
      .dec_i             (l3_q),
      .port_epoch_event_i(port_epoch_event),
      .epoch_event_i     (any_epoch_event),
      .active_change_i   (active_change),
      .may_alloc_i       (may_alloc_i),
      .free_valid_i      (free_pend_i),
      .free_set_i        (free_pend_set_i),
      .refused_o         (refused),
      .full_held_o       (full_held_o),
      .refuse_o          (refuse_o),
      .refuse_reason_o   (refuse_reason_o)
  );

  always_comb begin
    inflight_d = inflight_q;
    for (int p = 0; p < NumPairs; p++) begin
      if (wait_valid && (wait_pair == pair_t'(p))) inflight_d[p] = 1'b1;
      if (l1_keep && (l1_q.pair == pair_t'(p))) inflight_d[p] = 1'b1;
      if (l3_q.valid && !l3_q.ahead && (l3_q.pair == pair_t'(p))) inflight_d[p] = 1'b0;
    end
  end

  // a held result taken in this cycle needs a flush queue entry like a lookup in flight
  assign inflight_o = inflight_q | take_pend;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_q <= '0;
      l3_q <= '0;
      go_q <= '0;
      l3_free_q <= 1'b0;
      inflight_q <= '0;
      active_q <= '0;
      rr_ptr_q <= '0;
      arrive_turn_valid_q <= 1'b0;
      arrive_turn_q <= '0;
      streaming_q <= '0;
      multi_q <= '0;
      alloc_late_q <= 1'b0;
      alloc_late_set_q <= '0;
    end else begin
      if (wait_valid) l1_q <= wait_ent;
      else if (arrive_valid) l1_q <= arrive_ent;
      else l1_q <= ahead;
      l3_q <= l3_d;
      go_q <= go_d;
      l3_free_q <= free_next_i && (free_next_set_i == l2_set);
      inflight_q <= inflight_d;
      active_q <= active_i;
      if (wait_valid) rr_ptr_q <= next_pair(wait_pair);
      arrive_turn_valid_q <= |arrive_beat;
      if (|arrive_beat) arrive_turn_q <= rr_pair(arrive_beat, next_pair(arrive_turn_q));
      for (int p = 0; p < NumPairs; p++) begin
        if (beat_i[p] && swap_o[p].valid) begin
          streaming_q[p] <= multi_q[p];
          multi_q[p] <= 1'b0;
        end else if (beat_i[p]) begin
          streaming_q[p] <= 1'b1;
          multi_q[p] <= 1'b1;
        end
      end
      alloc_late_q <= alloc_req_o.valid;
      alloc_late_set_q <= alloc_req_o.set;
    end
  end

  `EB_ASSERT(OneLookupPerPair, wait_valid |-> !pair_bit(inflight_q, wait_pair))
  `EB_ASSERT(OneArrivalPerPair, arrive_valid |-> !pair_bit(inflight_q, arrive_turn_q))
  `EB_ASSERT(KeepOnce, l1_keep |-> $onehot(l1_head))
  `EB_ASSERT(AllocWayFree, alloc_req_o.valid |-> lines_i[line_index(
                           alloc_req_o.set, alloc_req_o.way)].state == LnFree)
  `EB_ASSERT(AllocAfterAlloc,
             alloc_req_o.valid && alloc_late_q |-> alloc_req_o.set != alloc_late_set_q)
  `EB_ASSERT(TakeWithoutDemand, (take_live & (inflight_q | wait_req)) == '0)
  `EB_ASSERT(OneSwapPerPair, (l3_take & take_live) == '0)
  `EB_ASSERT(OneAllocPerCycle, !(l3_alloc && take_alloc))
  `EB_ASSERT(HeldWayFree, take_alloc |-> lines_i[line_index(take_req.set, take_req.way
                          )].state == LnFree)
  `EB_ASSERT(FreeSeenEarly, l3_free_q == (free_pend_i && (free_pend_set_i == l3_q.set)))
  `EB_ASSERT(CancelOnDiscard, (cancel_o & ~discard_i) == '0)
  `EB_ASSERT(AllocSeenAhead,
             alloc_o.valid |-> alloc_ahead_o && (alloc_ahead_pair_o == alloc_o.pair))
  `EB_ASSERT(AllocQuiet, alloc_req_o.valid |-> alloc_quiet && (alloc_quiet_set == alloc_req_o.set))
  `EB_ASSERT(FrontQuiet, front_o.valid |-> front_quiet)
  `EB_ASSERT(TakeQuietStopped,
             (take_ready | go_d) == (take_quiet_o & ~{NumPairs{port_epoch_event}}))
  `EB_ASSERT(NoSwapOnLateEvent, any_epoch_event |-> (swap_o == '0) && !alloc_req_o.valid)

  for (genvar p = 0; p < NumPairs; p++) begin : g_take_check
    `EB_ASSERT(SwapQuietStopped, swap_o[p] == (discard_i[p] ? '0 : swap_quiet_o[p]))
    `EB_ASSERT(WaitQuiet, !discard_i[p] && !port_epoch_event |-> wait_req[p] == wait_req_quiet[p])
    `EB_ASSERT(HeldHitOpen,
               take_swap[p].valid && take_swap[p].rmw |-> lines_i[line_index(
                   take_swap[p].set, take_swap[p].way
               )].state == LnOpen)
  end

endmodule
