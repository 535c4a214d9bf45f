`include "eb_assert.svh"

module eb_sbuf_lookup
  import eb_pkg::*;
  import eb_sbuf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic    [NumPairs-1:0] wr_valid_i,
    input  sb_wr_t  [NumPairs-1:0] wr_i,
    input  logic    [NumPairs-1:0] need_i,
    output logic    [NumPairs-1:0] inflight_o,
    output gather_t [NumPairs-1:0] swap_o,

    input line_t [NumLines-1:0] lines_i,
    input logic  [NumPairs-1:0] commit_i,
    input logic  [NumPairs-1:0] discard_i,
    input logic  [NumPairs-1:0] active_i,
    input logic  [NumPairs-1:0] may_alloc_i,
    input logic                 free_pend_i,
    input set_t                 free_pend_set_i,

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
    logic   dirty;
    pair_t  pair;
    set_t   set;
    tag_t   tag;
    epoch_t epoch;
  } req_t;

  typedef struct packed {
    logic                valid;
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
    logic      dirty;
    pair_t     pair;
    set_t      set;
    tag_t      tag;
    epoch_t    epoch;
    decision_e dec;
    refuse_e   reason;
    way_t      way;
    way_mask_t same;
    way_mask_t blocking;
  } dec_t;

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

  pair_t rr_ptr_q;
  way_t way_ptr_q;

  logic any_epoch_event;
  set_t free_set;
  logic [NumPairs-1:0] presented_match;

  assign any_epoch_event = (|commit_i) || (|discard_i);
  assign free_set = free_pend_set_i;

  for (genvar p = 0; p < NumPairs; p++) begin : g_match
    assign presented_match[p] = wr_valid_i[p] && (wr_i[p].addr[AddrW-1:LineOffW] == ref_line_q[p]) &&
                                (wr_i[p].epoch == ref_epoch_q[p]);
  end

  function automatic logic set_event(logic dirty, set_t set, logic alloc_valid, set_t alloc_set,
                                     logic ev, logic free_valid, set_t free_set_v);
    return dirty || ev || (alloc_valid && (alloc_set == set)) ||
           (free_valid && (free_set_v == set));
  endfunction

  // arbitration, one new line per cycle
  logic [NumPairs-1:0] l0_req;
  logic l0_valid;
  pair_t l0_pair;

  assign l0_req   = need_i & ~inflight_q & ~refused_q & ~discard_i;

  assign l0_valid = |l0_req;
  assign l0_pair  = rr_pair(l0_req, rr_ptr_q);

  // set view
  view_t l2_d;
  always_comb begin
    l2_d = '0;
    l2_d.valid = l1_q.valid;
    l2_d.dirty = set_event(
      l1_q.dirty,
      l1_q.set,
      alloc_req_o.valid,
      alloc_req_o.set,
      any_epoch_event,
      free_pend_i,
      free_set
    );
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
      tag_match = lines_i[line_index(l1_q.set, way_t'(w))].tag == l1_q.tag;
      l2_d.free[w] = state == LnFree;
      l2_d.settled[w] = state inside {LnCommitted, LnDrain, LnReleased, LnFreeing};
      l2_d.same[w] = (state != LnFree) && tag_match;
      l2_d.hit[w] = (state == LnOpen) && (owner == l1_q.pair) && tag_match &&
          (lines_i[line_index(l1_q.set, way_t'(w))].epoch == l1_q.epoch);
      l2_d.blocking[w] = (state == LnCommitted) && (owner != l1_q.pair);
      for (int p = 0; p < NumPairs; p++) begin
        if ((state == LnOpen) && (owner == pair_t'(p))) l2_d.open_pairs[p] = 1'b1;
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
    end else if (!may_alloc_i[l2_q.pair]) begin
      l3_d.dec = DecRefuse;
      l3_d.reason = RefuseQuota;
    end else begin
      l3_d.dec = DecAlloc;
      l3_d.way = free_way;
    end
  end

  // apply, unless the set changed under the request or the beat moved on
  logic l3_live;
  logic l3_apply;
  beat_idx_t l3_beat;

  assign l3_live = l3_q.valid && !l3_q.dirty && !any_epoch_event &&
                   !(free_pend_i && (free_set == l3_q.set)) && wr_valid_i[l3_q.pair] &&
                   (wr_i[l3_q.pair].addr[AddrW-1:LineOffW] == {l3_q.tag, l3_q.set}) &&
                   (wr_i[l3_q.pair].epoch == l3_q.epoch);
  // quota is checked again where alloc_o is raised, because the stage-two check cannot see an
  // allocation made by the request one stage ahead
  assign l3_apply = l3_live && (l3_q.dec != DecRefuse) &&
                    !((l3_q.dec == DecAlloc) && !may_alloc_i[l3_q.pair]);
  assign l3_beat = wr_i[l3_q.pair].addr[LineOffW-1:BeatOffW];

  always_comb begin
    alloc_req_o = '0;
    alloc_o = '0;
    front_o = '0;
    swap_o = '0;
    if (l3_apply && (l3_q.dec == DecAlloc)) begin
      alloc_req_o = '{
          valid: 1'b1,
          pair: l3_q.pair,
          set: l3_q.set,
          way: l3_q.way,
          tag: l3_q.tag,
          epoch: l3_q.epoch,
          same: l3_q.same,
          beat: l3_beat
      };
      alloc_o = '{valid: 1'b1, pair: l3_q.pair, epoch: l3_q.epoch};
    end
    if (l3_apply) begin
      swap_o[l3_q.pair].valid = 1'b1;
      swap_o[l3_q.pair].set   = l3_q.set;
      swap_o[l3_q.pair].way   = l3_q.way;
      swap_o[l3_q.pair].tag   = l3_q.tag;
      swap_o[l3_q.pair].epoch = l3_q.epoch;
      swap_o[l3_q.pair].rmw   = l3_q.dec == DecHit;
    end
    if (l3_live && (l3_q.dec == DecRefuse) && (l3_q.reason != RefuseQuota)) begin
      front_o = '{valid: 1'b1, set: l3_q.set, ways: l3_q.blocking};
    end
  end

  // refusals hold until something in the set, the quota or an epoch changes
  always_comb begin
    refused_d  = refused_q;
    inflight_d = inflight_q;
    if (l0_valid) inflight_d[l0_pair] = 1'b1;
    if (l3_q.valid) inflight_d[l3_q.pair] = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      if (!presented_match[p] || any_epoch_event || (may_alloc_i[p] != may_alloc_q[p]) ||
          (active_i != active_q) || (free_pend_i && (free_set == ref_set_q[p]))) begin
        refused_d[p] = 1'b0;
      end
    end
    if (l3_live && (l3_q.dec == DecRefuse) && (may_alloc_i[l3_q.pair] == may_alloc_q[l3_q.pair]) &&
        (active_i == active_q)) begin
      refused_d[l3_q.pair] = 1'b1;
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
      rr_ptr_q <= '0;
      way_ptr_q <= '0;
    end else begin
      l1_q <= '{
          valid: l0_valid,
          dirty: 1'b0,
          pair: l0_pair,
          set: wr_i[l0_pair].addr[LineOffW+:SetW],
          tag: wr_i[l0_pair].addr[AddrW-1-:TagW],
          epoch: wr_i[l0_pair].epoch
      };
      l2_q <= l2_d;
      l3_q <= l3_d;
      inflight_q <= inflight_d;
      refused_q <= refused_d;
      if (l3_live && (l3_q.dec == DecRefuse)) begin
        reason_q[l3_q.pair] <= l3_q.reason;
        ref_set_q[l3_q.pair] <= l3_q.set;
        ref_line_q[l3_q.pair] <= {l3_q.tag, l3_q.set};
        ref_epoch_q[l3_q.pair] <= l3_q.epoch;
      end
      may_alloc_q <= may_alloc_i;
      active_q <= active_i;
      if (l0_valid) rr_ptr_q <= next_pair(l0_pair);
      if (alloc_req_o.valid) way_ptr_q <= way_ptr_q + 1'b1;
    end
  end

  `EB_ASSERT(OneLookupPerPair, l0_valid |-> !inflight_q[l0_pair])
  `EB_ASSERT(AllocWayFree, alloc_req_o.valid |-> lines_i[line_index(
                           alloc_req_o.set, alloc_req_o.way)].state == LnFree)
  `EB_ASSERT(RefuseHasReason, |refuse_o |-> |refused_q)

endmodule
