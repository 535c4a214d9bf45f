`include "eb_assert.svh"

module eb_sbuf_lookup_view
  import eb_pkg::*;
  import eb_sbuf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // first stage and the tags it read, whose valid and lookahead bits come from the check of
    // the first stage
    // verilator lint_off UNUSEDSIGNAL
    input  lk_req_t                 req_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                    req_valid_i,
    input  logic                    req_ahead_i,
    input  tag_rd_t  [ NumWays-1:0] tag_i,
    input  line_t    [NumLines-1:0] lines_i,
    output tag_err_t                tag_err_o,

    // events that repeat a lookup in their set
    input logic alloc_valid_i,
    input set_t alloc_set_i,
    input logic alloc_quiet_valid_i,
    input set_t alloc_quiet_set_i,
    input logic alloc_late_valid_i,
    input set_t alloc_late_set_i,
    input logic epoch_event_i,
    input logic free_valid_i,
    input set_t free_set_i,

    input logic       [PairSlots-1:0] wr_valid_i,
    input logic       [PairSlots-1:0] wr_quiet_i,
    input line_addr_t [ NumPairs-1:0] wr_line_i,
    input logic       [ NumPairs-1:0] active_i,
    input logic       [ NumPairs-1:0] may_alloc_i,

    output set_t    view_set_o,
    output lk_dec_t dec_o,
    // the same two terms as if no commit or discard arrived at the ports
    output logic    present_quiet_o,
    output logic    dirty_quiet_o
);

  localparam int unsigned WayCntW = $clog2(NumWays + 1);
  localparam int unsigned PairCntW = $clog2(NumPairs + 1);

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

  view_t view_d;
  view_t view_q;
  way_t  way_ptr_q;

  function automatic logic set_event(logic dirty, set_t set, logic event_valid, logic alloc_valid,
                                     set_t alloc_set, logic free_valid, set_t free_set);
    return dirty || event_valid || (alloc_valid && (alloc_set == set)) ||
           (free_valid && (free_set == set));
  endfunction

  // set view
  always_comb begin
    view_d = '0;
    view_d.valid = req_valid_i;
    view_d.ahead = req_ahead_i;
    view_d.dirty = set_event(req_i.dirty, req_i.set, epoch_event_i, alloc_valid_i, alloc_set_i,
                             free_valid_i, free_set_i) ||
        (alloc_late_valid_i && (alloc_late_set_i == req_i.set));
    view_d.cnt = req_i.cnt;
    view_d.pair = req_i.pair;
    view_d.set = req_i.set;
    view_d.tag = req_i.tag;
    view_d.epoch = req_i.epoch;
    for (int w = 0; w < NumWays; w++) begin
      line_state_e state;
      pair_t owner;
      logic tag_match;
      state = lines_i[line_index(req_i.set, way_t'(w))].state;
      owner = lines_i[line_index(req_i.set, way_t'(w))].owner;
      tag_match = !tag_i[w].uncorr && (tag_i[w].tag == req_i.tag);
      view_d.free[w] = state == LnFree;
      view_d.settled[w] = state inside {LnCommitted, LnDrain, LnReleased, LnFreeing};
      view_d.same[w] = (state != LnFree) && tag_match;
      view_d.hit[w] = (state == LnOpen) && (owner == req_i.pair) && tag_match &&
          (lines_i[line_index(req_i.set, way_t'(w))].parity == req_i.epoch[0]);
      view_d.blocking[w] = (state == LnCommitted) && (owner != req_i.pair);
      for (int p = 0; p < NumPairs; p++) begin
        if ((state == LnOpen) && (owner == pair_t'(p))) view_d.open_pairs[p] = 1'b1;
      end
    end
  end

  // tag errors of every set read, a cancelled one included
  line_t [NumWays-1:0] req_ways;
  for (genvar w = 0; w < NumWays; w++) begin : g_req_ways
    assign req_ways[w] = lines_i[line_index(req_i.set, way_t'(w))];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tag_err_o <= '0;
    else tag_err_o <= tag_errors(tag_i, req_ways, req_i.set, req_i.valid);
  end

  // the beat that waits for the lookup keeps its address until the lookup ends, so the address
  // is compared one stage early; its epoch can move on at a close and is compared at the end
  logic present;
  always_comb begin
    present = 1'b0;
    present_quiet_o = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == view_q.pair) begin
        present = wr_valid_i[p] && (wr_line_i[p] == {view_q.tag, view_q.set});
        present_quiet_o = wr_quiet_i[p] && (wr_line_i[p] == {view_q.tag, view_q.set});
      end
    end
  end

  assign dirty_quiet_o = set_event(
      view_q.dirty,
      view_q.set,
      epoch_event_i,
      alloc_quiet_valid_i,
      alloc_quiet_set_i,
      free_valid_i,
      free_set_i
  );

  // decision: coalesce, allocate or refuse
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
      free_cnt = free_cnt + WayCntW'(view_q.free[w]);
      settled_cnt = settled_cnt + WayCntW'(view_q.settled[w]);
      if (view_q.hit[w]) begin
        hit_any = 1'b1;
        hit_way = way_t'(w);
      end
    end
    free_way = rr_way(view_q.free, way_ptr_q);
    for (int p = 0; p < NumPairs; p++) begin
      if (active_i[p] && !view_q.open_pairs[p] && (view_q.pair != pair_t'(p))) begin
        others = others + 1'b1;
      end
    end
    rule_ok = (free_cnt + settled_cnt) > WayCntW'(others);

    dec_o = '0;
    dec_o.valid = view_q.valid;
    dec_o.ahead = view_q.ahead;
    dec_o.dirty = set_event(view_q.dirty, view_q.set, epoch_event_i, alloc_valid_i, alloc_set_i,
                            free_valid_i, free_set_i);
    dec_o.cnt = view_q.cnt;
    dec_o.pair = view_q.pair;
    dec_o.set = view_q.set;
    dec_o.tag = view_q.tag;
    dec_o.epoch = view_q.epoch;
    dec_o.present = present;
    dec_o.same = view_q.same;
    dec_o.blocking = view_q.blocking;
    dec_o.reason = RefuseNone;
    if (hit_any) begin
      dec_o.dec = DecHit;
      dec_o.way = hit_way;
    end else if (free_cnt == '0) begin
      dec_o.dec = DecRefuse;
      dec_o.reason = RefuseSetFull;
    end else if (!rule_ok) begin
      dec_o.dec = DecRefuse;
      dec_o.reason = RefuseSetRule;
    end else if (!pair_bit(may_alloc_i, view_q.pair)) begin
      dec_o.dec = DecRefuse;
      dec_o.reason = RefuseQuota;
    end else begin
      dec_o.dec = DecAlloc;
      dec_o.way = free_way;
    end
  end

  assign view_set_o = view_q.set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_q <= '0;
      way_ptr_q <= '0;
    end else begin
      view_q <= view_d;
      if (alloc_valid_i) way_ptr_q <= way_ptr_q + 1'b1;
    end
  end

endmodule
