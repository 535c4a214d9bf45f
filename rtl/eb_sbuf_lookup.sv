`include "eb_assert.svh"

module eb_sbuf_lookup
  import eb_pkg::*;
  import eb_sbuf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // head requests from the boundary register
    input  logic      [PairSlots-1:0] wr_valid_i,
    input  sb_head_t  [ NumPairs-1:0] wr_i,
    input  logic      [NumPairs-1:0] need_i,
    input  logic      [NumPairs-1:0] room_i,
    input  logic      [NumPairs-1:0] steady_i,
    input  logic      [NumPairs-1:0] perm_i,
    input  disc_cnt_t [NumPairs-1:0] disc_cnt_i,
    output logic      [NumPairs-1:0] inflight_o,
    output gather_t   [NumPairs-1:0] swap_o,

    // head requests of this cycle, which take a held result in the next cycle
    input  logic       [NumPairs-1:0] head_valid_i,
    input  sb_head_t   [NumPairs-1:0] head_i,
    input  logic       [NumPairs-1:0] beat_i,
    input  logic       [NumPairs-1:0] beat_last_i,
    output logic       [NumPairs-1:0] take_o,
    output line_addr_t [NumPairs-1:0] take_line_o,
    output epoch_t     [NumPairs-1:0] take_epoch_o,
    output logic       [NumPairs-1:0] cancel_o,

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
    logic      valid;
    logic      ahead;
    logic      arrive;
    logic      dirty;
    disc_cnt_t cnt;
    pair_t     pair;
    set_t      set;
    tag_t      tag;
    epoch_t    epoch;
  } req_t;

  typedef struct packed {
    logic                valid;
    logic                ahead;
    logic                dirty;
    disc_cnt_t           cnt;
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
    disc_cnt_t cnt;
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
    disc_cnt_t  cnt;
    set_t       set;
    tag_t       tag;
    epoch_t     epoch;
    way_t       way;
    way_mask_t  same;
    line_addr_t next;
  } hold_t;

  // held result taken in the cycle after its head request, with the request's first beat
  typedef struct packed {
    logic      valid;
    disc_cnt_t cnt;
    beat_idx_t beat;
    hold_t     hold;
  } take_t;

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
  logic [NumPairs-1:0] ahead_cand;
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

  // Head requests are compared against held results and lookaheads from the boundary register
  // copy (wr_i), a cycle after they arrive. Only the take of a held result compares the
  // arriving head, and that compare feeds registers alone.
  line_addr_t [NumPairs-1:0] head_line;
  logic [NumPairs-1:0] hold_ok;
  logic [NumPairs-1:0] hold_match;
  logic [NumPairs-1:0] hold_wait;
  logic [NumPairs-1:0] ahead_wait;

  for (genvar p = 0; p < NumPairs; p++) begin : g_held
    assign head_line[p] = head_i[p].addr[AddrW-1:LineOffW];
    // a held allocation without quota leaves the request to the lookup, which refuses it
    assign hold_ok[p] = hold_q[p].valid && (!hold_q[p].alloc || may_alloc_i[p]);
    assign hold_match[p] = head_valid_i[p] && hold_ok[p] &&
                           (head_line[p] == {hold_q[p].tag, hold_q[p].set}) &&
                           (head_i[p].epoch == hold_q[p].epoch);
    assign hold_wait[p] = wr_valid_i[p] && hold_ok[p] &&
                          (wr_line[p] == {hold_q[p].tag, hold_q[p].set}) &&
                          (wr_i[p].epoch == hold_q[p].epoch);
    assign ahead_wait[p] = ahead_fly_q[p] && wr_valid_i[p] && (wr_line[p] == ahead_line_q[p]) &&
                           (wr_i[p].epoch == ahead_epoch_q[p]);
  end

  // First stage check of a speculative read. A read made for an arriving head goes on only if
  // the registered copy of that head still needs a line, and a lookahead whose line the head
  // now asks for becomes that head's lookup.
  logic [NumPairs-1:0] l1_head;
  logic l1_keep;
  logic l1_convert;

  for (genvar p = 0; p < NumPairs; p++) begin : g_l1_head
    assign l1_head[p] = l1_q.valid && (l1_q.pair == pair_t'(p)) && need_i[p] &&
                        (wr_line[p] == {l1_q.tag, l1_q.set}) && (wr_i[p].epoch == l1_q.epoch) &&
                        (l1_q.cnt == disc_cnt_i[p]) && !inflight_q[p] && !refused_q[p] &&
                        !late_discard_i[p] && !hold_wait[p];
  end

  assign l1_keep = (|l1_head) && (l1_q.ahead || !pair_bit(ahead_wait, l1_q.pair));
  assign l1_convert = l1_keep && l1_q.ahead;

  // requests waiting in the boundary register come first
  logic [NumPairs-1:0] wait_req;
  logic wait_valid;
  pair_t wait_pair;
  line_addr_t wait_line;
  epoch_t wait_epoch;
  disc_cnt_t wait_cnt;

  assign wait_req = need_i & ~inflight_q & ~refused_q & ~late_discard_i & ~hold_wait &
                    ~ahead_wait & ~(l1_keep ? l1_head : '0);
  assign wait_valid = (|wait_req) && !stall_i;
  assign wait_pair = rr_pair(wait_req, rr_ptr_q);

  always_comb begin
    wait_line  = '0;
    wait_epoch = '0;
    wait_cnt   = '0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == wait_pair) begin
        wait_line  = wr_line[p];
        wait_epoch = wr_i[p].epoch;
        wait_cnt   = disc_cnt_i[p];
      end
    end
  end

  // The pair whose beat was taken in the last cycle presents its next AW now. Its tag read is
  // made from the arriving address under a select held in registers, or from its pending
  // lookahead, which the arriving head is likely to ask for. A pair that has written more than
  // one beat into its line gets lookaheads and no turn, because its next AW most likely stays in
  // the line and a read for it would take the slot its lookahead needs.
  logic [NumPairs-1:0] streaming_q;
  logic [NumPairs-1:0] multi_q;
  logic [NumPairs-1:0] arrive_beat;
  logic arrive_turn_valid_q;
  pair_t arrive_turn_q;
  logic arrive_open;
  logic arrive_valid;
  line_addr_t arrive_line;
  epoch_t arrive_epoch;
  disc_cnt_t arrive_cnt;

  assign arrive_open = arrive_turn_valid_q && !stall_i && !(|wait_req) &&
                       !pair_bit(inflight_q, arrive_turn_q) && !pair_bit(refused_q, arrive_turn_q) &&
                       !hold_q[arrive_turn_q].valid;
  assign arrive_valid = arrive_open;
  assign arrive_beat  = beat_i & ~streaming_q;

  always_comb begin
    arrive_line  = '0;
    arrive_epoch = '0;
    arrive_cnt   = '0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == arrive_turn_q) begin
        arrive_line  = head_line[p];
        arrive_epoch = head_i[p].epoch;
        arrive_cnt   = disc_cnt_i[p];
      end
    end
  end

  // set view
  view_t l2_d;
  always_comb begin
    l2_d = '0;
    l2_d.valid = l1_q.valid && (!l1_q.arrive || l1_keep);
    l2_d.ahead = l1_q.ahead && !l1_convert;
    l2_d.dirty = set_event(
      l1_q.dirty,
      l1_q.set,
      alloc_req_o.valid,
      alloc_req_o.set,
      any_epoch_event,
      free_pend_i,
      free_set
    ) || (alloc_late_q && (alloc_late_set_q == l1_q.set));
    l2_d.cnt = l1_q.cnt;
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
    l3_d.cnt = l2_q.cnt;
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

  // apply, unless the set changed under the request or the request moved on
  beat_idx_t l3_wr_beat;
  epoch_t l3_wr_epoch;
  logic l3_wr_valid;
  logic l3_may_alloc;
  logic l3_may_alloc_q;
  logic l3_live;
  logic l3_apply;
  logic l3_alloc;
  logic l3_fresh;
  line_addr_t l3_next;

  always_comb begin
    l3_wr_beat  = '0;
    l3_wr_epoch = '0;
    l3_wr_valid = 1'b0;
    l3_fresh    = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == l3_q.pair) begin
        l3_wr_beat  = wr_i[p].addr[LineOffW-1:BeatOffW];
        l3_wr_epoch = wr_i[p].epoch;
        l3_wr_valid = wr_valid_i[p];
        l3_fresh    = (l3_q.cnt == disc_cnt_i[p]) && !discard_i[p];
      end
    end
  end
  assign l3_may_alloc = pair_bit(may_alloc_i, l3_q.pair);
  assign l3_may_alloc_q = pair_bit(may_alloc_q, l3_q.pair);
  assign l3_next = {l3_q.tag, l3_q.set} + 1'b1;

  // commits, discards and quota arrive late, so they gate the result last
  logic l3_settled;
  logic l3_live_early;
  logic [NumPairs-1:0] go_d;
  logic [NumPairs-1:0] go_q;
  logic [NumPairs-1:0] l3_take;

  assign l3_settled = l3_q.valid && !l3_q.ahead && !l3_q.dirty && l3_q.present && !l3_free_q &&
                      l3_fresh;
  assign l3_live_early = l3_settled && l3_wr_valid && (l3_wr_epoch == l3_q.epoch);
  assign l3_live = l3_live_early && !any_epoch_event;

  // A hit or an allocation is chosen in the cycle before it is applied, while its head request
  // is still presented, so the write port shows the new line in the cycle of the swap. Quota
  // and permission are checked again when it is applied, and a result that fails then is
  // withdrawn from the port in the same cycle.
  for (genvar p = 0; p < NumPairs; p++) begin : g_go
    assign go_d[p] = l3_d.valid && !l3_d.ahead && !l3_d.dirty && l3_d.present &&
                     (l3_d.pair == pair_t'(p)) && (l3_d.dec != DecRefuse) &&
                     ((l3_d.dec != DecAlloc) || may_alloc_i[p]) &&
                     !(free_next_i && (free_next_set_i == l2_q.set)) &&
                     (l3_d.cnt == disc_cnt_i[p]) && !discard_i[p] && perm_i[p] &&
                     wr_valid_i[p] && (wr_line[p] == {l3_d.tag, l3_d.set}) &&
                     (wr_i[p].epoch == l3_d.epoch) && !port_epoch_event;
    assign l3_take[p] = go_q[p] && l3_q.valid && (l3_q.pair == pair_t'(p)) && l3_fresh &&
                        perm_i[p] && ((l3_q.dec != DecAlloc) || may_alloc_i[p]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) go_q <= '0;
    else go_q <= go_d;
  end

  assign l3_apply = |l3_take;
  assign l3_alloc = l3_apply && (l3_q.dec == DecAlloc);

  // A held result is chosen in the cycle its head request arrives and taken from a register in
  // the next, so no input reaches an allocation. The choice gives way to what the deciding
  // lookup and this cycle's events may do in either cycle.
  logic l3_next_alloc;
  logic l3_next_front;
  logic [NumPairs-1:0] take_ready;
  take_t [NumPairs-1:0] take_q;
  logic [NumPairs-1:0] take_live;
  logic [NumPairs-1:0] take_allocs;
  logic take_alloc;
  alloc_req_t take_req;

  assign l3_next_alloc = l3_d.valid && !l3_d.ahead && !l3_d.dirty && (l3_d.dec == DecAlloc);
  assign l3_next_front = l3_d.valid && !l3_d.ahead && !l3_d.dirty && (l3_d.dec == DecRefuse) &&
                         (l3_d.reason != RefuseQuota);

  for (genvar p = 0; p < NumPairs; p++) begin : g_take
    logic set_busy;
    assign set_busy = held_set_event(
        hold_q[p].set,
        alloc_req_o.valid,
        alloc_req_o.set,
        free_pend_i,
        free_set,
        front_o.valid,
        front_o.set
    ) || (free_next_i && (free_next_set_i == hold_q[p].set)) ||
        (l3_next_alloc && (hold_q[p].alloc || (l3_d.set == hold_q[p].set))) ||
        (l3_next_front && (l3_d.set == hold_q[p].set));
    assign take_ready[p] = hold_match[p] && room_i[p] && steady_i[p] && perm_i[p] &&
                           !inflight_q[p] && !refused_q[p] && !take_q[p].valid &&
                           !wait_req[p] && !global_change && !port_epoch_event &&
                           !hold_free_q[p] && !set_busy &&
                           (hold_q[p].cnt == disc_cnt_i[p]) && !discard_i[p] &&
                           (!hold_q[p].alloc || (turn_q == pair_t'(p)));
    assign take_live[p] = take_q[p].valid && (take_q[p].cnt == disc_cnt_i[p]) && !discard_i[p] &&
                          perm_i[p] && (!take_q[p].hold.alloc || may_alloc_i[p]);
    assign take_allocs[p] = take_live[p] && take_q[p].hold.alloc;
    assign take_o[p] = take_ready[p] || go_d[p];
    assign take_line_o[p] = go_d[p] ? {l3_d.tag, l3_d.set} : {hold_q[p].tag, hold_q[p].set};
    assign take_epoch_o[p] = go_d[p] ? l3_d.epoch : hold_q[p].epoch;
    assign cancel_o[p] = (take_q[p].valid && !take_live[p]) || (go_q[p] && !l3_take[p]);
  end

  assign take_alloc = |take_allocs;

  always_comb begin
    take_req = '0;
    for (int p = 0; p < NumPairs; p++) begin
      if (take_allocs[p]) begin
        take_req = '{
            valid: 1'b1,
            pair: pair_t'(p),
            set: take_q[p].hold.set,
            way: take_q[p].hold.way,
            tag: take_q[p].hold.tag,
            epoch: take_q[p].hold.epoch,
            same: take_q[p].hold.same,
            beat: take_q[p].beat
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= '0;
    end else begin
      for (int p = 0; p < NumPairs; p++) begin
        take_q[p] <= '{
            valid: take_ready[p],
            cnt: disc_cnt_i[p],
            beat: head_i[p].addr[LineOffW-1:BeatOffW],
            hold: hold_q[p]
        };
      end
    end
  end

  // the turn goes first to a request that waited for it, then to a pair at the last beat of its
  // line, and stays while its pair still holds an allocation
  always_comb begin
    logic [NumPairs-1:0] holders;
    logic [NumPairs-1:0] waiting;
    for (int p = 0; p < NumPairs; p++) begin
      holders[p] = hold_d[p].valid && hold_d[p].alloc;
      waiting[p] = hold_wait[p] && hold_q[p].alloc && !take_ready[p];
    end
    turn_d = turn_q;
    if ((waiting & holders) != '0) begin
      turn_d = rr_pair(waiting & holders, next_pair(turn_q));
    end else if ((beat_last_i & holders) != '0) begin
      turn_d = rr_pair(beat_last_i & holders, next_pair(turn_q));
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
      if (!l3_alloc && take_allocs[p]) begin
        alloc_o = '{valid: 1'b1, pair: pair_t'(p), epoch: take_q[p].hold.epoch};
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
        swap_o[p].first = l3_wr_beat;
        swap_o[p].last  = l3_wr_beat;
      end
      if (take_live[p]) begin
        swap_o[p].valid = 1'b1;
        swap_o[p].set   = take_q[p].hold.set;
        swap_o[p].way   = take_q[p].hold.way;
        swap_o[p].tag   = take_q[p].hold.tag;
        swap_o[p].epoch = take_q[p].hold.epoch;
        swap_o[p].rmw   = !take_q[p].hold.alloc;
        swap_o[p].first = take_q[p].beat;
        swap_o[p].last  = take_q[p].beat;
      end
    end
  end

  // lookahead: a pair that starts a line asks for the next one, in slots no demand wants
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
      if (take_live[p]) begin
        ahead_cand[p] = 1'b1;
        ahead_target[p] = take_q[p].hold.next;
        ahead_target_epoch[p] = take_q[p].hold.epoch;
      end
      if (late_discard_i[p]) ahead_cand[p] = 1'b0;
    end
  end

  assign ahead_valid = !stall_i && !(|wait_req) && !arrive_valid && (|ahead_cand);
  assign ahead_pair = rr_pair(ahead_cand, ahead_ptr_q);

  // Every select of the tag address is a register. Only the address bits of the arriving head
  // come from an input.
  assign tag_re_o  = rst_ni && (stall_i || wait_valid || arrive_valid || ahead_valid);
  assign tag_set_o = stall_i ? stall_set_i :
                     wait_valid ? wait_line[SetW-1:0] :
                     arrive_valid ? arrive_line[SetW-1:0] : ahead_line[SetW-1:0];

  disc_cnt_t ahead_cnt;

  always_comb begin
    ahead_line  = '0;
    ahead_epoch = '0;
    ahead_cnt   = '0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == ahead_pair) begin
        ahead_line  = ahead_target[p];
        ahead_epoch = ahead_target_epoch[p];
        ahead_cnt   = disc_cnt_i[p];
      end
    end
  end

  // lookahead state and held results
  logic l3_hold;
  assign l3_hold = l3_q.valid && l3_q.ahead && !l3_q.dirty && (l3_q.dec != DecRefuse) &&
                   l3_fresh && !global_change &&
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
          ) || take_ready[p] || (hold_q[p].alloc && !may_alloc_i[p])) begin
        hold_d[p].valid = 1'b0;
      end
      if (l3_q.valid && l3_q.ahead && current) begin
        ahead_fly_d[p] = 1'b0;
        if (l3_hold && ahead_fly_q[p]) begin
          hold_d[p] = '{
              valid: 1'b1,
              alloc: l3_q.dec == DecAlloc,
              cnt: l3_q.cnt,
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
      if ((wait_valid && (wait_pair == pair_t'(p))) || late_discard_i[p]) begin
        ahead_pend_d[p] = 1'b0;
      end
      if (l1_convert && (l1_q.pair == pair_t'(p))) ahead_fly_d[p] = 1'b0;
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
      if (wait_valid && (wait_pair == pair_t'(p))) inflight_d[p] = 1'b1;
      if (l1_keep && (l1_q.pair == pair_t'(p))) inflight_d[p] = 1'b1;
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
  // a held result taken in this cycle needs a flush queue entry like a lookup in flight
  for (genvar p = 0; p < NumPairs; p++) begin : g_inflight
    assign inflight_o[p] = inflight_q[p] || take_q[p].valid;
  end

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
      arrive_turn_valid_q <= 1'b0;
      streaming_q <= '0;
      multi_q <= '0;
      arrive_turn_q <= '0;
      ahead_ptr_q <= '0;
      turn_q <= '0;
      way_ptr_q <= '0;
      alloc_late_q <= 1'b0;
      alloc_late_set_q <= '0;
    end else begin
      alloc_late_q <= alloc_req_o.valid;
      alloc_late_set_q <= alloc_req_o.set;
      if (wait_valid) begin
        l1_q <= '{
            valid: 1'b1,
            ahead: 1'b0,
            arrive: 1'b0,
            dirty: 1'b0,
            cnt: wait_cnt,
            pair: wait_pair,
            set: wait_line[SetW-1:0],
            tag: wait_line[LineAddrW-1-:TagW],
            epoch: wait_epoch
        };
      end else if (arrive_valid) begin
        l1_q <= '{
            valid: 1'b1,
            ahead: 1'b0,
            arrive: 1'b1,
            dirty: 1'b0,
            cnt: arrive_cnt,
            pair: arrive_turn_q,
            set: arrive_line[SetW-1:0],
            tag: arrive_line[LineAddrW-1-:TagW],
            epoch: arrive_epoch
        };
      end else begin
        l1_q <= '{
            valid: ahead_valid,
            ahead: 1'b1,
            arrive: 1'b0,
            dirty: 1'b0,
            cnt: ahead_cnt,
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
      if (ahead_valid) ahead_ptr_q <= next_pair(ahead_pair);
      turn_q <= turn_d;
      if (alloc_req_o.valid) way_ptr_q <= way_ptr_q + 1'b1;
    end
  end

  `EB_ASSERT(OneLookupPerPair, wait_valid |-> !pair_bit(inflight_q, wait_pair))
  `EB_ASSERT(OneArrivalPerPair, arrive_valid |-> !pair_bit(inflight_q, arrive_turn_q))
  `EB_ASSERT(KeepOnce, l1_keep |-> $onehot(l1_head))
  `EB_ASSERT(AllocWayFree, alloc_req_o.valid |-> lines_i[line_index(
                           alloc_req_o.set, alloc_req_o.way)].state == LnFree)
  `EB_ASSERT(AllocAfterAlloc,
             alloc_req_o.valid && alloc_late_q |-> alloc_req_o.set != alloc_late_set_q)
  `EB_ASSERT(RefuseHasReason, |refuse_o |-> |refused_q)
  `EB_ASSERT(TakeWithoutDemand, (take_live & (inflight_q | wait_req)) == '0)
  `EB_ASSERT(OneSwapPerPair, (l3_take & take_live) == '0)
  `EB_ASSERT(OneAllocPerCycle, !(l3_alloc && take_alloc))
  `EB_ASSERT(OneHeldAlloc, $onehot0(take_allocs))
  `EB_ASSERT(HeldWayFree, take_alloc |-> lines_i[line_index(take_req.set, take_req.way
                          )].state == LnFree)
  `EB_ASSERT(FreeSeenEarly, l3_free_q == (free_pend_i && (free_set == l3_q.set)))
  `EB_ASSERT(NoSwapOnLateEvent, any_epoch_event |-> (swap_o == '0) && !alloc_req_o.valid)
  `EB_COVER(HeldTaken, |take_live)
  `EB_COVER(HeldTakenTogether, $countones(take_live) > 1)

  for (genvar p = 0; p < NumPairs; p++) begin : g_take_check
    `EB_ASSERT(HeldFreeSeenEarly, hold_free_q[p] == (free_pend_i && (free_set == hold_q[p].set)))
    `EB_ASSERT(HeldAllocOnTurn, take_ready[p] && hold_q[p].alloc |-> turn_q == pair_t'(p))
    `EB_ASSERT(HeldHitOpen,
               take_live[p] && !take_q[p].hold.alloc |-> lines_i[line_index(
                   take_q[p].hold.set, take_q[p].hold.way
               )].state == LnOpen)
  end

endmodule
