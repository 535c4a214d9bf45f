`include "eb_assert.svh"

module eb_sbuf_lookup
  import eb_pkg::*;
  import eb_sbuf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic    [PairSlots-1:0] wr_valid_i,
    input  sb_wr_t  [ NumPairs-1:0] wr_i,
    input  logic    [NumPairs-1:0] need_i,
    input  logic    [NumPairs-1:0] room_i,
    output logic    [NumPairs-1:0] inflight_o,
    output gather_t [NumPairs-1:0] swap_o,
    output logic    [NumPairs-1:0] ready_o,

    input line_t [NumLines-1:0] lines_i,

    // tag RAM of the lookup, lent to the atomic unit's set reads
    output logic                  tag_re_o,
    output set_t                  tag_set_o,
    input  tag_rd_t [NumWays-1:0] tag_i,
    input  logic                  stall_i,
    input  set_t                  stall_set_i,
    output tag_err_t              tag_err_o,

    input logic  [NumPairs-1:0] commit_i,
    input logic  [NumPairs-1:0] discard_i,
    input logic  [NumPairs-1:0] late_commit_i,
    input logic  [NumPairs-1:0] late_discard_i,
    input logic  [NumPairs-1:0] active_i,
    input logic  [NumPairs-1:0] may_alloc_i,
    input logic                 free_pend_i,
    input set_t                 free_pend_set_i,
    input logic                 free_next_i,
    input set_t                 free_next_set_i,

    output alloc_req_t                alloc_req_o,
    output alloc_evt_t                alloc_o,
    output set_ways_t                 front_o,
    output logic       [NumPairs-1:0] refuse_o,
    output refuse_e    [NumPairs-1:0] refuse_reason_o
);

  localparam int unsigned WayCntW = $clog2(NumWays + 1);
  localparam int unsigned PairCntW = $clog2(NumPairs + 1);

  typedef enum logic [1:0] {
    DecHit    = 2'd0,
    DecAlloc  = 2'd1,
    DecRefuse = 2'd2
  } decision_e;

  typedef struct packed {
    logic   valid;
    logic   ahead;
    logic   dirty;
    pair_t  pair;
    set_t   set;
    tag_t   tag;
    epoch_t epoch;
  } req_t;

  typedef struct packed {
    logic                valid;
    logic                ahead;
    logic                dirty;
    pair_t               pair;
    set_t                set;
    tag_t                tag;
    epoch_t              epoch;
    way_mask_t           hit;
    way_mask_t           free;
    way_mask_t           settled;
    way_mask_t           same;
    way_mask_t           blocking;
    logic [NumPairs-1:0] open_pairs;
  } view_t;

  typedef struct packed {
    logic      valid;
    logic      ahead;
    logic      dirty;
    pair_t     pair;
    set_t      set;
    tag_t      tag;
    epoch_t    epoch;
    logic      present;
    decision_e dec;
    refuse_e   reason;
    way_t      way;
    way_mask_t same;
    way_mask_t blocking;
  } dec_t;

  // lookahead result held for the pair's next line
  typedef struct packed {
    logic       valid;
    logic       alloc;
    set_t       set;
    tag_t       tag;
    epoch_t     epoch;
    way_t       way;
    way_mask_t  same;
    line_addr_t next;
  } hold_t;

  req_t l1_q;
  view_t l2_q;
  dec_t l3_q;
  logic [NumPairs-1:0] inflight_q;
  logic [NumPairs-1:0] inflight_d;

  logic [NumPairs-1:0] refused_q;
  logic [NumPairs-1:0] refused_d;
  refuse_e [NumPairs-1:0] reason_q;
  set_t [NumPairs-1:0] ref_set_q;
  line_addr_t [NumPairs-1:0] ref_line_q;
  epoch_t [NumPairs-1:0] ref_epoch_q;
  logic [NumPairs-1:0] may_alloc_q;
  logic [NumPairs-1:0] active_q;

  hold_t [NumPairs-1:0] hold_q;
  hold_t [NumPairs-1:0] hold_d;
  logic [NumPairs-1:0] ahead_pend_q;
  logic [NumPairs-1:0] ahead_pend_d;
  logic [NumPairs-1:0] ahead_fly_q;
  logic [NumPairs-1:0] ahead_fly_d;
  line_addr_t [NumPairs-1:0] ahead_line_q;
  line_addr_t [NumPairs-1:0] ahead_line_d;
  epoch_t [NumPairs-1:0] ahead_epoch_q;
  epoch_t [NumPairs-1:0] ahead_epoch_d;

  pair_t rr_ptr_q;
  pair_t ahead_ptr_q;
  pair_t turn_q;
  pair_t turn_d;
  way_t way_ptr_q;

  logic any_epoch_event;
  logic active_change;
  logic global_change;
  set_t free_set;
  logic [NumPairs-1:0] presented_match;
  line_addr_t [NumPairs-1:0] wr_line;

  // the allocation of the previous cycle reaches lines_i one cycle late
  logic alloc_late_q;
  set_t alloc_late_set_q;

  // A free in the set of the deciding lookup or of a held result is compared a cycle early,
  // from the free picker's search, to keep the picker's set register off alloc_o.
  logic l3_free_q;
  logic [NumPairs-1:0] hold_free_q;

  // The line state takes commits and discards a cycle after the ports, so the lookup goes by the
  // late copies. Refusals alone are also cleared at the port, so that refuse_o falls as before.
  logic port_epoch_event;
  assign any_epoch_event = (|late_commit_i) || (|late_discard_i);
  assign port_epoch_event = (|commit_i) || (|discard_i);
  assign active_change = active_i != active_q;
  assign global_change = any_epoch_event || active_change;
  assign free_set = free_pend_set_i;

  for (genvar p = 0; p < NumPairs; p++) begin : g_match
    assign wr_line[p] = wr_i[p].addr[AddrW-1:LineOffW];
    assign presented_match[p] = wr_valid_i[p] && (wr_line[p] == ref_line_q[p]) &&
                                (wr_i[p].epoch == ref_epoch_q[p]);
  end

  function automatic logic set_event(logic dirty, set_t set, logic alloc_valid, set_t alloc_set,
                                     logic ev, logic free_valid, set_t free_set_v);
    return dirty || ev || (alloc_valid && (alloc_set == set)) ||
           (free_valid && (free_set_v == set));
  endfunction

  // anything that can change a held result: allocation, free or refusal in its set
  function automatic logic held_set_event(set_t set, logic alloc_valid, set_t alloc_set,
                                          logic free_valid, set_t free_set_v, logic front_valid,
                                          set_t front_set);
    return (alloc_valid && (alloc_set == set)) || (free_valid && (free_set_v == set)) ||
           (front_valid && (front_set == set));
  endfunction

  // demand lookups: a presented beat for a line the pair does not hold
  logic [NumPairs-1:0] hold_hit;
  logic [NumPairs-1:0] hold_match;
  logic [NumPairs-1:0] ahead_match;
  logic [NumPairs-1:0] l0_req;
  logic [NumPairs-1:0] l0_ahead;
  logic [NumPairs-1:0] demand_req;
  logic demand_valid;
  pair_t demand_pair;
  line_addr_t demand_line;
  epoch_t demand_epoch;

  assign l0_req   = need_i & ~inflight_q & ~refused_q & ~late_discard_i;
  assign l0_ahead = hold_match | ahead_match;

  for (genvar p = 0; p < NumPairs; p++) begin : g_demand
    // a held allocation without quota leaves the beat to the lookup, which refuses it
    assign hold_hit[p] = hold_q[p].valid && (wr_line[p] == {hold_q[p].tag, hold_q[p].set}) &&
                         (wr_i[p].epoch == hold_q[p].epoch) && (!hold_q[p].alloc || may_alloc_i[p]);
    assign hold_match[p] = hold_hit[p] && wr_valid_i[p];
    // the lookahead for this line is already in the pipeline
    assign ahead_match[p] = ahead_fly_q[p] && wr_valid_i[p] && (wr_line[p] == ahead_line_q[p]) &&
                            (wr_i[p].epoch == ahead_epoch_q[p]);
  end

  // beats that no held or coming lookahead result serves
  assign demand_req   = l0_req & ~l0_ahead;
  assign demand_valid = (|demand_req) && !stall_i;
  assign demand_pair  = rr_pair(demand_req, rr_ptr_q);

  always_comb begin
    demand_line  = '0;
    demand_epoch = '0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == demand_pair) begin
        demand_line  = wr_line[p];
        demand_epoch = wr_i[p].epoch;
      end
    end
  end

  // set view
  view_t l2_d;
  always_comb begin
    l2_d = '0;
    l2_d.valid = l1_q.valid;
    l2_d.ahead = l1_q.ahead;
    l2_d.dirty = set_event(
      l1_q.dirty,
      l1_q.set,
      alloc_req_o.valid,
      alloc_req_o.set,
      any_epoch_event,
      free_pend_i,
      free_set
    ) || (alloc_late_q && (alloc_late_set_q == l1_q.set));
    l2_d.pair = l1_q.pair;
    l2_d.set = l1_q.set;
    l2_d.tag = l1_q.tag;
    l2_d.epoch = l1_q.epoch;
    for (int w = 0; w < NumWays; w++) begin
      line_state_e state;
      pair_t owner;
      logic tag_match;
      state = lines_i[line_index(l1_q.set, way_t'(w))].state;
      owner = lines_i[line_index(l1_q.set, way_t'(w))].owner;
      tag_match = !tag_i[w].uncorr && (tag_i[w].tag == l1_q.tag);
      l2_d.free[w] = state == LnFree;
      l2_d.settled[w] = state inside {LnCommitted, LnDrain, LnReleased, LnFreeing};
      l2_d.same[w] = (state != LnFree) && tag_match;
      l2_d.hit[w] = (state == LnOpen) && (owner == l1_q.pair) && tag_match &&
          (lines_i[line_index(l1_q.set, way_t'(w))].parity == l1_q.epoch[0]);
      l2_d.blocking[w] = (state == LnCommitted) && (owner != l1_q.pair);
      for (int p = 0; p < NumPairs; p++) begin
        if ((state == LnOpen) && (owner == pair_t'(p))) l2_d.open_pairs[p] = 1'b1;
      end
    end
  end

  // tag errors of the set in the first stage
  line_t [NumWays-1:0] l1_ways;
  for (genvar w = 0; w < NumWays; w++) begin : g_l1_ways
    assign l1_ways[w] = lines_i[line_index(l1_q.set, way_t'(w))];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tag_err_o <= '0;
    else tag_err_o <= tag_errors(tag_i, l1_ways, l1_q.set, l1_q.valid);
  end

  // the beat that waits for the lookup keeps its address until the lookup ends, so the address
  // is compared one stage early; its epoch can move on at a close and is compared at the end
  logic l2_present;
  always_comb begin
    l2_present = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == l2_q.pair) begin
        l2_present = wr_valid_i[p] && (wr_line[p] == {l2_q.tag, l2_q.set});
      end
    end
  end

  // decision: coalesce, allocate or refuse
  dec_t l3_d;
  always_comb begin
    logic [WayCntW-1:0] free_cnt;
    logic [WayCntW-1:0] settled_cnt;
    logic [PairCntW-1:0] others;
    logic rule_ok;
    logic hit_any;
    way_t hit_way;
    way_t free_way;
    free_cnt = '0;
    settled_cnt = '0;
    others = '0;
    hit_any = 1'b0;
    hit_way = '0;
    free_way = '0;
    for (int w = NumWays - 1; w >= 0; w--) begin
      free_cnt = free_cnt + WayCntW'(l2_q.free[w]);
      settled_cnt = settled_cnt + WayCntW'(l2_q.settled[w]);
      if (l2_q.hit[w]) begin
        hit_any = 1'b1;
        hit_way = way_t'(w);
      end
    end
    free_way = rr_way(l2_q.free, way_ptr_q);
    for (int p = 0; p < NumPairs; p++) begin
      if (active_i[p] && !l2_q.open_pairs[p] && (l2_q.pair != pair_t'(p))) begin
        others = others + 1'b1;
      end
    end
    rule_ok = (free_cnt + settled_cnt) > WayCntW'(others);

    l3_d = '0;
    l3_d.valid = l2_q.valid;
    l3_d.ahead = l2_q.ahead;
    l3_d.dirty = set_event(
      l2_q.dirty,
      l2_q.set,
      alloc_req_o.valid,
      alloc_req_o.set,
      any_epoch_event,
      free_pend_i,
      free_set
    );
    l3_d.pair = l2_q.pair;
    l3_d.set = l2_q.set;
    l3_d.tag = l2_q.tag;
    l3_d.epoch = l2_q.epoch;
    l3_d.present = l2_present;
    l3_d.same = l2_q.same;
    l3_d.blocking = l2_q.blocking;
    l3_d.reason = RefuseNone;
    if (hit_any) begin
      l3_d.dec = DecHit;
      l3_d.way = hit_way;
    end else if (free_cnt == '0) begin
      l3_d.dec = DecRefuse;
      l3_d.reason = RefuseSetFull;
    end else if (!rule_ok) begin
      l3_d.dec = DecRefuse;
      l3_d.reason = RefuseSetRule;
    end else if (!pair_bit(may_alloc_i, l2_q.pair)) begin
      l3_d.dec = DecRefuse;
      l3_d.reason = RefuseQuota;
    end else begin
      l3_d.dec = DecAlloc;
      l3_d.way = free_way;
    end
  end

  // apply, unless the set changed under the request or the beat moved on
  beat_idx_t l3_wr_beat;
  epoch_t l3_wr_epoch;
  logic l3_wr_valid;
  logic l3_may_alloc;
  logic l3_may_alloc_q;
  logic l3_live;
  logic l3_apply;
  logic l3_alloc;
  line_addr_t l3_next;

  always_comb begin
    l3_wr_beat  = '0;
    l3_wr_epoch = '0;
    l3_wr_valid = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == l3_q.pair) begin
        l3_wr_beat  = wr_i[p].addr[LineOffW-1:BeatOffW];
        l3_wr_epoch = wr_i[p].epoch;
        l3_wr_valid = wr_valid_i[p];
      end
    end
  end
  assign l3_may_alloc = pair_bit(may_alloc_i, l3_q.pair);
  assign l3_may_alloc_q = pair_bit(may_alloc_q, l3_q.pair);
  assign l3_next = {l3_q.tag, l3_q.set} + 1'b1;

  // commits, discards and quota arrive late, so they gate the result last
  logic l3_live_early;
  logic l3_settled;
  logic l3_alloc_maybe;
  logic l3_front_maybe;
  logic [NumPairs-1:0] l3_ready;
  logic [NumPairs-1:0] l3_take;

  assign l3_settled = l3_q.valid && !l3_q.ahead && !l3_q.dirty && l3_q.present && !l3_free_q;
  assign l3_live_early = l3_settled && l3_wr_valid && (l3_wr_epoch == l3_q.epoch);
  assign l3_live = l3_live_early && !any_epoch_event;

  // the held results give way to what this result may do before the beat is seen, so no pair's
  // acceptance depends on another pair's beat
  assign l3_alloc_maybe = l3_settled && (l3_q.dec == DecAlloc);
  assign l3_front_maybe = l3_settled && (l3_q.dec == DecRefuse) && (l3_q.reason != RefuseQuota);

  // quota is checked again here, because the stage-two check cannot see an allocation made by
  // the request one stage ahead
  for (genvar p = 0; p < NumPairs; p++) begin : g_l3_ready
    assign l3_ready[p] = l3_settled && (l3_q.pair == pair_t'(p)) &&
                         (wr_i[p].epoch == l3_q.epoch) && !any_epoch_event &&
                         (l3_q.dec != DecRefuse) && !((l3_q.dec == DecAlloc) && !may_alloc_i[p]);
    assign l3_take[p] = l3_ready[p] && wr_valid_i[p];
  end

  assign l3_apply = |l3_take;
  assign l3_alloc = l3_apply && (l3_q.dec == DecAlloc);

  // take a held result when the first beat of its line arrives; a demand allocation goes first
  // held hits of every pair are taken at once, a held allocation only on its pair's turn, so the
  // one allocation of a cycle is known before any beat is seen
  logic [NumPairs-1:0] take_ready;
  logic [NumPairs-1:0] take_sel;
  logic take_valid;
  logic take_alloc;
  alloc_req_t take_req;

  for (genvar p = 0; p < NumPairs; p++) begin : g_take
    assign take_ready[p] = hold_hit[p] && room_i[p] && !inflight_q[p] && !refused_q[p] &&
                           !global_change && !hold_free_q[p] &&
                           !(l3_alloc_maybe && (hold_q[p].alloc || (l3_q.set == hold_q[p].set))) &&
                           !(l3_front_maybe && (l3_q.set == hold_q[p].set)) &&
                           (!hold_q[p].alloc || (turn_q == pair_t'(p)));
    assign take_sel[p] = take_ready[p] && need_i[p];
  end

  assign take_valid = |take_sel;

  always_comb begin
    take_alloc = 1'b0;
    take_req   = '0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == turn_q) begin
        take_alloc = take_sel[p] && hold_q[p].alloc;
        take_req = '{
            valid: 1'b1,
            pair: turn_q,
            set: hold_q[p].set,
            way: hold_q[p].way,
            tag: hold_q[p].tag,
            epoch: hold_q[p].epoch,
            same: hold_q[p].same,
            beat: wr_i[p].addr[LineOffW-1:BeatOffW]
        };
      end
    end
  end

  // a beat is accepted when it opens the line of its demand lookup or of a held result
  assign ready_o = l3_ready | take_ready;

  // the turn goes first to a beat that waited for it, then to a pair at the last beat of its line,
  // and stays while its pair still holds an allocation
  always_comb begin
    logic [NumPairs-1:0] holders;
    logic [NumPairs-1:0] waiting;
    logic [NumPairs-1:0] soon;
    for (int p = 0; p < NumPairs; p++) begin
      holders[p] = hold_d[p].valid && hold_d[p].alloc;
      waiting[p] = hold_match[p] && hold_q[p].alloc && !take_sel[p];
      soon[p] = wr_valid_i[p] && (wr_i[p].addr[LineOffW-1:BeatOffW] == BeatIdxW'(BeatsPerLine - 1));
    end
    turn_d = turn_q;
    if ((waiting & holders) != '0) begin
      turn_d = rr_pair(waiting & holders, next_pair(turn_q));
    end else if ((soon & holders) != '0) begin
      turn_d = rr_pair(soon & holders, next_pair(turn_q));
    end else if (!pair_bit(holders, turn_q) && (holders != '0)) begin
      turn_d = rr_pair(holders, next_pair(turn_q));
    end
  end

  always_comb begin
    front_o = '0;
    if (l3_live && (l3_q.dec == DecRefuse) && (l3_q.reason != RefuseQuota)) begin
      front_o = '{valid: 1'b1, set: l3_q.set, ways: l3_q.blocking};
    end
  end

  always_comb begin
    alloc_req_o = '0;
    alloc_o = '0;
    swap_o = '0;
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
      if (!l3_alloc && take_sel[p] && hold_q[p].alloc) begin
        alloc_o = '{valid: 1'b1, pair: pair_t'(p), epoch: hold_q[p].epoch};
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
      end
      if (take_sel[p]) begin
        swap_o[p].valid = 1'b1;
        swap_o[p].set   = hold_q[p].set;
        swap_o[p].way   = hold_q[p].way;
        swap_o[p].tag   = hold_q[p].tag;
        swap_o[p].epoch = hold_q[p].epoch;
        swap_o[p].rmw   = !hold_q[p].alloc;
      end
    end
  end

  // lookahead: a pair that starts a line asks for the next one, in slots no demand wants
  logic [NumPairs-1:0] ahead_cand;
  line_addr_t [NumPairs-1:0] ahead_target;
  epoch_t [NumPairs-1:0] ahead_target_epoch;
  logic ahead_valid;
  pair_t ahead_pair;
  line_addr_t ahead_line;
  epoch_t ahead_epoch;

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      ahead_cand[p] = ahead_pend_q[p];
      ahead_target[p] = ahead_line_q[p];
      ahead_target_epoch[p] = ahead_epoch_q[p];
      if (l3_take[p]) begin
        ahead_cand[p] = 1'b1;
        ahead_target[p] = l3_next;
        ahead_target_epoch[p] = l3_q.epoch;
      end
      if (take_sel[p]) begin
        ahead_cand[p] = 1'b1;
        ahead_target[p] = hold_q[p].next;
        ahead_target_epoch[p] = hold_q[p].epoch;
      end
      if (late_discard_i[p]) ahead_cand[p] = 1'b0;
    end
  end

  assign ahead_valid = !stall_i && !(|demand_req) && (|ahead_cand);

  // the tags of a set are read in the cycle its lookup enters the pipeline
  assign tag_re_o  = rst_ni && (stall_i || demand_valid || ahead_valid);
  assign tag_set_o = stall_i ? stall_set_i :
                     demand_valid ? demand_line[SetW-1:0] : ahead_line[SetW-1:0];
  assign ahead_pair  = rr_pair(ahead_cand, ahead_ptr_q);

  always_comb begin
    ahead_line  = '0;
    ahead_epoch = '0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == ahead_pair) begin
        ahead_line  = ahead_target[p];
        ahead_epoch = ahead_target_epoch[p];
      end
    end
  end

  // lookahead state and held results
  logic l3_hold;
  assign l3_hold = l3_q.valid && l3_q.ahead && !l3_q.dirty && (l3_q.dec != DecRefuse) &&
                   !global_change &&
                   !held_set_event(
      l3_q.set,
      alloc_req_o.valid,
      alloc_req_o.set,
      free_pend_i,
      free_set,
      front_o.valid,
      front_o.set
  );

  always_comb begin
    hold_d = hold_q;
    ahead_pend_d = ahead_pend_q;
    ahead_fly_d = ahead_fly_q;
    ahead_line_d = ahead_line_q;
    ahead_epoch_d = ahead_epoch_q;
    for (int p = 0; p < NumPairs; p++) begin
      logic current;
      current = (l3_q.pair == pair_t'(p)) && (ahead_line_q[p] == {l3_q.tag, l3_q.set}) &&
                (ahead_epoch_q[p] == l3_q.epoch);
      if (global_change || held_set_event(
              hold_q[p].set,
              alloc_req_o.valid,
              alloc_req_o.set,
              free_pend_i,
              free_set,
              front_o.valid,
              front_o.set
          ) || take_sel[p] || (hold_q[p].alloc && !may_alloc_i[p])) begin
        hold_d[p].valid = 1'b0;
      end
      if (l3_q.valid && l3_q.ahead && current) begin
        ahead_fly_d[p] = 1'b0;
        if (l3_hold && ahead_fly_q[p]) begin
          hold_d[p] = '{
              valid: 1'b1,
              alloc: l3_q.dec == DecAlloc,
              set: l3_q.set,
              tag: l3_q.tag,
              epoch: l3_q.epoch,
              way: l3_q.way,
              same: l3_q.same,
              next: l3_next
          };
        end
      end
      // a new target makes an older lookahead of the pair stale
      if (ahead_cand[p]) begin
        ahead_fly_d[p]   = 1'b0;
        ahead_pend_d[p]  = 1'b1;
        ahead_line_d[p]  = ahead_target[p];
        ahead_epoch_d[p] = ahead_target_epoch[p];
      end
      if (ahead_valid && (ahead_pair == pair_t'(p))) begin
        ahead_pend_d[p] = 1'b0;
        ahead_fly_d[p]  = 1'b1;
      end
      if ((demand_valid && (demand_pair == pair_t'(p))) || late_discard_i[p]) begin
        ahead_pend_d[p] = 1'b0;
      end
      if (late_discard_i[p]) begin
        ahead_fly_d[p]  = 1'b0;
        hold_d[p].valid = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l3_free_q   <= 1'b0;
      hold_free_q <= '0;
    end else begin
      l3_free_q <= free_next_i && (free_next_set_i == l2_q.set);
      for (int p = 0; p < NumPairs; p++) begin
        hold_free_q[p] <= free_next_i && (free_next_set_i == hold_d[p].set);
      end
    end
  end

  // refusals hold until something in the set, the quota or an epoch changes
  always_comb begin
    refused_d  = refused_q;
    inflight_d = inflight_q;
    for (int p = 0; p < NumPairs; p++) begin
      if (demand_valid && (demand_pair == pair_t'(p))) inflight_d[p] = 1'b1;
      if (l3_q.valid && !l3_q.ahead && (l3_q.pair == pair_t'(p))) inflight_d[p] = 1'b0;
      if (!presented_match[p] || port_epoch_event || any_epoch_event ||
          (may_alloc_i[p] != may_alloc_q[p]) || active_change ||
          (free_pend_i && (free_set == ref_set_q[p]))) begin
        refused_d[p] = 1'b0;
      end
      if (l3_live && !port_epoch_event && (l3_q.dec == DecRefuse) &&
          (l3_may_alloc == l3_may_alloc_q) && !active_change && (l3_q.pair == pair_t'(p))) begin
        refused_d[p] = 1'b1;
      end
    end
  end

  for (genvar p = 0; p < NumPairs; p++) begin : g_refuse
    assign refuse_o[p] = refused_q[p] && presented_match[p];
    assign refuse_reason_o[p] = refuse_o[p] ? reason_q[p] : RefuseNone;
  end
  assign inflight_o = inflight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_q <= '0;
      l2_q <= '0;
      l3_q <= '0;
      inflight_q <= '0;
      refused_q <= '0;
      reason_q <= '{default: RefuseNone};
      ref_set_q <= '0;
      ref_line_q <= '0;
      ref_epoch_q <= '0;
      may_alloc_q <= '0;
      active_q <= '0;
      hold_q <= '0;
      ahead_pend_q <= '0;
      ahead_fly_q <= '0;
      ahead_line_q <= '0;
      ahead_epoch_q <= '0;
      rr_ptr_q <= '0;
      ahead_ptr_q <= '0;
      turn_q <= '0;
      way_ptr_q <= '0;
      alloc_late_q <= 1'b0;
      alloc_late_set_q <= '0;
    end else begin
      alloc_late_q <= alloc_req_o.valid;
      alloc_late_set_q <= alloc_req_o.set;
      if (demand_valid) begin
        l1_q <= '{
            valid: 1'b1,
            ahead: 1'b0,
            dirty: 1'b0,
            pair: demand_pair,
            set: demand_line[SetW-1:0],
            tag: demand_line[LineAddrW-1-:TagW],
            epoch: demand_epoch
        };
      end else begin
        l1_q <= '{
            valid: ahead_valid,
            ahead: 1'b1,
            dirty: 1'b0,
            pair: ahead_pair,
            set: ahead_line[SetW-1:0],
            tag: ahead_line[LineAddrW-1-:TagW],
            epoch: ahead_epoch
        };
      end
      l2_q <= l2_d;
      l3_q <= l3_d;
      inflight_q <= inflight_d;
      refused_q <= refused_d;
      for (int p = 0; p < NumPairs; p++) begin
        if (l3_live && !port_epoch_event && (l3_q.dec == DecRefuse) && (l3_q.pair == pair_t'(p)))
        begin
          reason_q[p] <= l3_q.reason;
          ref_set_q[p] <= l3_q.set;
          ref_line_q[p] <= {l3_q.tag, l3_q.set};
          ref_epoch_q[p] <= l3_q.epoch;
        end
      end
      may_alloc_q <= may_alloc_i;
      active_q <= active_i;
      hold_q <= hold_d;
      ahead_pend_q <= ahead_pend_d;
      ahead_fly_q <= ahead_fly_d;
      ahead_line_q <= ahead_line_d;
      ahead_epoch_q <= ahead_epoch_d;
      if (demand_valid) rr_ptr_q <= next_pair(demand_pair);
      if (ahead_valid) ahead_ptr_q <= next_pair(ahead_pair);
      turn_q <= turn_d;
      if (alloc_req_o.valid) way_ptr_q <= way_ptr_q + 1'b1;
    end
  end

  `EB_ASSERT(OneLookupPerPair, demand_valid |-> !pair_bit(inflight_q, demand_pair))
  `EB_ASSERT(AllocWayFree, alloc_req_o.valid |-> lines_i[line_index(
                           alloc_req_o.set, alloc_req_o.way)].state == LnFree)
  `EB_ASSERT(AllocAfterAlloc,
             alloc_req_o.valid && alloc_late_q |-> alloc_req_o.set != alloc_late_set_q)
  `EB_ASSERT(RefuseHasReason, |refuse_o |-> |refused_q)
  `EB_ASSERT(TakeWithoutDemand, (take_sel & (inflight_q | demand_req)) == '0)
  `EB_ASSERT(OneSwapPerPair, (l3_take & take_sel) == '0)
  `EB_ASSERT(OneAllocPerCycle, !(l3_alloc && take_alloc))
  `EB_ASSERT(HeldWayFree, take_alloc |-> lines_i[line_index(take_req.set, take_req.way
                          )].state == LnFree)
  `EB_ASSERT(FreeSeenEarly, l3_free_q == (free_pend_i && (free_set == l3_q.set)))
  `EB_ASSERT(NoSwapOnLateEvent, any_epoch_event |-> (swap_o == '0) && !alloc_req_o.valid)
  `EB_COVER(HeldTaken, take_valid)
  `EB_COVER(HeldTakenTogether, $countones(take_sel) > 1)

  for (genvar p = 0; p < NumPairs; p++) begin : g_take_check
    `EB_ASSERT(HeldFreeSeenEarly, hold_free_q[p] == (free_pend_i && (free_set == hold_q[p].set)))
    `EB_ASSERT(HeldAllocOnTurn,
               take_sel[p] && hold_q[p].alloc |-> take_alloc && (turn_q == pair_t'(p)))
    `EB_ASSERT(HeldHitOpen,
               take_sel[p] && !hold_q[p].alloc |-> lines_i[line_index(
                   hold_q[p].set, hold_q[p].way
               )].state == LnOpen)
  end

endmodule
