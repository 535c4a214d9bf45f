`include "eb_assert.svh"

module eb_quota
  import eb_pkg::*;
#(
    localparam int unsigned NumCases = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input pair_cfg_t [NumPairs-1:0] cfg_i,
    input logic      [NumPairs-1:0] active_i,

    // refused lookups of presented writes
    input logic    [NumPairs-1:0] refuse_i,
    input refuse_e [NumPairs-1:0] refuse_reason_i,

    // line events from the store buffer
    input alloc_evt_t alloc_i,
    input free_evt_t  free_i,

    // epoch outcome
    input logic   [NumPairs-1:0] commit_i,
    input epoch_t [NumPairs-1:0] commit_epoch_i,
    input logic   [NumPairs-1:0] discard_i,

    // Permission for an allocation two cycles on, after the store buffer's boundary register, in
    // three cases of the allocation made in the cycle between: none, the pair's own or another
    // pair's. Reserved and pool grants come apart from borrowing, which the store buffer also
    // stops for a cycle after a set-full refusal.
    output logic      [NumPairs-1:0][NumCases-1:0] may_alloc_o,
    output logic      [NumPairs-1:0][NumCases-1:0] may_borrow_o,

    // results
    output logic      [NumPairs-1:0] wm_close_o,
    output logic      [NumPairs-1:0] reclaim_close_o,
    output line_cnt_t [NumPairs-1:0] lines_o
);

  localparam int unsigned NumSlots = 2;
  localparam int unsigned SumW = LineCntW + $clog2(NumPairs + 1);

  typedef logic [SumW-1:0] sum_t;

  // a pair number past the build reads entry 0
  function automatic pair_t in_build(pair_t pair);
    return (32'(pair) < NumPairs) ? pair : pair_t'(0);
  endfunction

  localparam line_cnt_t Reserved = line_cnt_t'(ResvLines);
  localparam sum_t TotalLines = sum_t'(NumLines);
  localparam sum_t ReservedSum = sum_t'(ResvLines);

  // per pair counts
  line_cnt_t [NumPairs-1:0][NumSlots-1:0] open_cnt_q;
  line_cnt_t [NumPairs-1:0][NumSlots-1:0] open_cnt_d;
  epoch_t    [NumPairs-1:0][NumSlots-1:0] open_epoch_q;
  epoch_t    [NumPairs-1:0][NumSlots-1:0] open_epoch_d;
  line_cnt_t [NumPairs-1:0]               open_total_q;
  line_cnt_t [NumPairs-1:0]               open_total_d;
  line_cnt_t [NumPairs-1:0]               committed_q;
  line_cnt_t [NumPairs-1:0]               committed_d;
  line_cnt_t [NumPairs-1:0]               count_q;
  line_cnt_t [NumPairs-1:0]               count_d;
  line_cnt_t [NumPairs-1:0]               borrowed_q;
  line_cnt_t [NumPairs-1:0]               borrowed_d;
  logic      [NumPairs-1:0]               active_q;

  // permission and reclaim; the second copies are the ones the store buffer uses now
  logic      [NumPairs-1:0][NumCases-1:0] grant_d;
  logic      [NumPairs-1:0][NumCases-1:0] grant_q;
  logic      [NumPairs-1:0][NumCases-1:0] grant_used_q;
  logic      [NumPairs-1:0][NumCases-1:0] borrow_d;
  logic      [NumPairs-1:0][NumCases-1:0] borrow_q;
  logic      [NumPairs-1:0][NumCases-1:0] borrow_used_q;
  logic                                   alloc_q;
  pair_t                                  alloc_pair_q;
  logic                                   set_full_q;
  logic      [NumPairs-1:0]               may_alloc;
  logic      [NumPairs-1:0]               borrow_only;
  logic      [NumPairs-1:0]               starved_q;
  logic      [NumPairs-1:0]               starved_d;

  // watermark pipeline
  line_cnt_t [NumPairs-1:0]               wm_resv_cap_q;
  line_cnt_t [NumPairs-1:0]               wm_resv_cap_d;
  line_cnt_t [NumPairs-1:0]               wm_shared_cap_q;
  line_cnt_t [NumPairs-1:0]               wm_shared_cap_d;
  line_cnt_t [NumPairs-1:0]               wm_count_q;
  logic      [NumPairs-1:0]               wm_active_q;
  logic      [NumPairs-1:0]               wm_close_q;
  logic      [NumPairs-1:0]               wm_close_d;

  // event decode
  logic      [NumPairs-1:0]               alloc_hit;
  logic      [NumPairs-1:0]               free_hit;
  logic      [NumPairs-1:0]               alloc_taken;
  logic      [NumPairs-1:0]               alloc_to_committed;
  logic      [NumPairs-1:0]               alloc_no_slot;
  logic      [NumPairs-1:0][NumSlots-1:0] commit_slot;
  line_cnt_t [NumPairs-1:0]               moved;
  line_cnt_t [NumPairs-1:0]               dropped;

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      alloc_hit[p] = alloc_i.valid && (alloc_i.pair == pair_t'(p));
      free_hit[p]  = free_i.valid && (free_i.pair == pair_t'(p));
    end
  end

  // count update
  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      line_cnt_t [NumSlots-1:0] slot_cnt;
      logic      [NumSlots-1:0] slot_match;
      logic      [NumSlots-1:0] slot_empty;
      logic      [NumSlots-1:0] slot_take;
      line_cnt_t                kept;
      logic                     to_open;
      logic                     slot_found;
      line_cnt_t                borrow_sum;

      for (int s = 0; s < NumSlots; s++) begin
        commit_slot[p][s] = commit_i[p] && (open_cnt_q[p][s] != '0) &&
                            (open_epoch_q[p][s] == commit_epoch_i[p]);
      end

      // the two slots never share a tag, so a commit moves at most one of them
      moved[p] = '0;
      kept = open_total_q[p];
      if (commit_slot[p][0]) begin
        moved[p] = open_cnt_q[p][0];
        kept = open_cnt_q[p][1];
      end else if (commit_slot[p][1]) begin
        moved[p] = open_cnt_q[p][1];
        kept = open_cnt_q[p][0];
      end

      for (int s = 0; s < NumSlots; s++) begin
        slot_cnt[s]   = commit_slot[p][s] ? '0 : open_cnt_q[p][s];
        slot_match[s] = (slot_cnt[s] != '0) && (open_epoch_q[p][s] == alloc_i.epoch);
        slot_empty[s] = (slot_cnt[s] == '0);
      end

      // an allocation in the cycle of a discard is dropped with the epoch
      to_open = alloc_hit[p] && !discard_i[p] &&
                !(commit_i[p] && (alloc_i.epoch == commit_epoch_i[p]));
      alloc_to_committed[p] = alloc_hit[p] && !discard_i[p] && commit_i[p] &&
                              (alloc_i.epoch == commit_epoch_i[p]);

      slot_take = '0;
      if (slot_match[0]) begin
        slot_take[0] = to_open;
      end else if (slot_match[1]) begin
        slot_take[1] = to_open;
      end else if (slot_empty[0]) begin
        slot_take[0] = to_open;
      end else if (slot_empty[1]) begin
        slot_take[1] = to_open;
      end
      slot_found = |slot_take;
      alloc_no_slot[p] = to_open && !slot_found;
      alloc_taken[p] = alloc_to_committed[p] || slot_found;

      for (int s = 0; s < NumSlots; s++) begin
        open_cnt_d[p][s]   = discard_i[p] ? '0 : slot_cnt[s] + line_cnt_t'(slot_take[s]);
        open_epoch_d[p][s] = (slot_take[s] && slot_empty[s]) ? alloc_i.epoch : open_epoch_q[p][s];
      end

      open_total_d[p] = discard_i[p] ? '0 : kept + line_cnt_t'(slot_found);
      dropped[p] = discard_i[p] ? kept : '0;
      committed_d[p] = committed_q[p] + moved[p] + line_cnt_t'(alloc_to_committed[p]) -
                       line_cnt_t'(free_hit[p]);
      count_d[p] = count_q[p] + line_cnt_t'(alloc_taken[p]) - line_cnt_t'(free_hit[p]) - dropped[p];

      // a pair's borrowed lines are paid back first by its frees and discards
      borrow_sum = borrowed_q[p] + line_cnt_t'(alloc_taken[p] && borrow_only[p]);
      if (borrow_sum > dropped[p] + line_cnt_t'(free_hit[p])) begin
        borrowed_d[p] = borrow_sum - dropped[p] - line_cnt_t'(free_hit[p]);
      end else begin
        borrowed_d[p] = '0;
      end
    end
  end

  // occupancy as seen by the shared pool
  line_cnt_t [NumPairs-1:0] count_inflight;
  line_cnt_t [NumPairs-1:0] occupancy;
  logic      [NumPairs-1:0] occ_grows;
  sum_t                     count_sum;
  logic                     alloc_inflight;

  always_comb begin
    count_sum = '0;
    for (int q = 0; q < NumPairs; q++) begin
      occupancy[q] = (active_q[q] && (count_q[q] < Reserved)) ? Reserved : count_q[q];
      occ_grows[q] = !active_q[q] || (count_q[q] >= Reserved);
      count_inflight[q] = count_q[q] + line_cnt_t'(alloc_hit[q]);
      count_sum = count_sum + sum_t'(count_q[q]);
    end
    alloc_inflight = alloc_i.valid;
  end

  // the permission in use now, by the case of the last cycle's allocation
  logic set_full;
  always_comb begin
    set_full = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      if (refuse_i[p] && (refuse_reason_i[p] == RefuseSetFull)) set_full = 1'b1;
    end
    for (int p = 0; p < NumPairs; p++) begin
      logic [1:0] k;
      k = !alloc_q ? 2'd0 : (alloc_pair_q == pair_t'(p)) ? 2'd1 : 2'd2;
      may_alloc[p] = grant_used_q[p][k] || (borrow_used_q[p][k] && !set_full_q);
      borrow_only[p] = !grant_used_q[p][k] && borrow_used_q[p][k] && !set_full_q;
    end
  end

  // Permission, counting the allocation made in this cycle and, by case, one more in the next.
  // Another pair's allocation is counted as if it lands above its reservation.
  logic                reclaim;
  logic                starving;

  assign reclaim  = |starved_q;

  // borrowing stops on the starved state of the next cycle; a starvation that a refusal of the
  // next cycle starts is covered by the store buffer's stop after a set-full refusal
  assign starving = |starved_d;

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      sum_t      pool_sum;
      logic      pool_step;
      line_cnt_t borrow_inflight;

      pool_sum = sum_t'(count_q[p]);
      for (int q = 0; q < NumPairs; q++) begin
        if (q != p) begin
          pool_sum = pool_sum + sum_t'(occupancy[q]);
        end
      end

      // the pool sum rises by one if this cycle's allocation is ours or lands above a reservation
      pool_step = alloc_i.valid &&
          ((alloc_i.pair == pair_t'(p)) || occ_grows[in_build(alloc_i.pair)]);

      borrow_inflight = borrowed_q[p] + line_cnt_t'(alloc_hit[p] && borrow_only[p]);

      for (int k = 0; k < NumCases; k++) begin
        sum_t      held;
        sum_t      pool;
        line_cnt_t own;
        line_cnt_t borrowed;
        logic      any_free;
        logic      resv_ok;
        logic      shared_ok;
        logic      borrow_ok;
        held = count_sum + sum_t'(alloc_inflight) + sum_t'(k != 0);
        pool = pool_sum + sum_t'(pool_step) + sum_t'(k != 0);
        own = count_inflight[p] + line_cnt_t'(k == 1);
        borrowed = borrow_inflight + line_cnt_t'(k == 1);
        any_free = held < TotalLines;
        resv_ok = (own < Reserved) && any_free;
        shared_ok = (own < cfg_i[p].line_limit) && (pool < TotalLines);
        borrow_ok = cfg_i[p].borrow_en && !starving && (borrowed < cfg_i[p].borrow_limit) &&
                    any_free;
        grant_d[p][k] = active_i[p] && (resv_ok || shared_ok);
        borrow_d[p][k] = active_i[p] && borrow_ok;
      end
    end
  end

  // reclaim and watermark capacities
  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      sum_t others_count;
      sum_t others_occ;
      sum_t resv_cap;
      sum_t shared_cap;

      others_count = '0;
      others_occ   = '0;
      for (int q = 0; q < NumPairs; q++) begin
        if (q != p) begin
          others_count = others_count + sum_t'(count_q[q]);
          others_occ   = others_occ + sum_t'(occupancy[q]);
        end
      end

      // lines the pair could hold with no more lines of the others
      resv_cap   = (others_count > TotalLines) ? '0 : TotalLines - others_count;
      shared_cap = (others_occ > TotalLines) ? '0 : TotalLines - others_occ;

      // an owner short of its reservation whose write finds its set full
      if (!active_q[p] || (count_q[p] >= Reserved) || alloc_hit[p] || discard_i[p]) begin
        starved_d[p] = 1'b0;
      end else if (starved_q[p]) begin
        starved_d[p] = 1'b1;
      end else begin
        starved_d[p] = refuse_i[p] && (refuse_reason_i[p] == RefuseSetFull);
      end

      wm_resv_cap_d[p] = (resv_cap < ReservedSum) ? line_cnt_t'(resv_cap) : Reserved;
      wm_shared_cap_d[p] = (shared_cap < sum_t'(cfg_i[p].line_limit)) ?
          line_cnt_t'(shared_cap) : cfg_i[p].line_limit;
    end
  end

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      line_cnt_t cap;
      line_cnt_t room;

      cap = (wm_resv_cap_q[p] > wm_shared_cap_q[p]) ? wm_resv_cap_q[p] : wm_shared_cap_q[p];
      room = (cap > wm_count_q[p]) ? cap - wm_count_q[p] : '0;
      wm_close_d[p] = wm_active_q[p] && (room <= line_cnt_t'(cfg_i[p].headroom));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_cnt_q      <= '0;
      open_epoch_q    <= '0;
      open_total_q    <= '0;
      committed_q     <= '0;
      count_q         <= '0;
      borrowed_q      <= '0;
      active_q        <= '0;
      grant_q         <= '0;
      grant_used_q    <= '0;
      borrow_q        <= '0;
      borrow_used_q   <= '0;
      alloc_q         <= 1'b0;
      alloc_pair_q    <= '0;
      set_full_q      <= 1'b0;
      starved_q       <= '0;
      wm_resv_cap_q   <= '0;
      wm_shared_cap_q <= '0;
      wm_count_q      <= '0;
      wm_active_q     <= '0;
      wm_close_q      <= '0;
    end else begin
      open_cnt_q      <= open_cnt_d;
      open_epoch_q    <= open_epoch_d;
      open_total_q    <= open_total_d;
      committed_q     <= committed_d;
      count_q         <= count_d;
      borrowed_q      <= borrowed_d;
      active_q        <= active_i;
      grant_q         <= grant_d;
      grant_used_q    <= grant_q;
      borrow_q        <= borrow_d;
      borrow_used_q   <= borrow_q;
      alloc_q         <= alloc_i.valid;
      alloc_pair_q    <= alloc_i.pair;
      set_full_q      <= set_full;
      starved_q       <= starved_d;
      wm_resv_cap_q   <= wm_resv_cap_d;
      wm_shared_cap_q <= wm_shared_cap_d;
      wm_count_q      <= count_q;
      wm_active_q     <= active_q;
      wm_close_q      <= wm_close_d;
    end
  end

  assign may_alloc_o = grant_q;
  assign may_borrow_o = borrow_q;
  assign wm_close_o = wm_close_q;
  assign lines_o = count_q;

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      reclaim_close_o[p] = reclaim && (borrowed_q[p] != '0);
    end
  end

  // checks
  `EB_ASSERT(AllocPermitted, alloc_i.valid |-> may_alloc[alloc_i.pair])
  `EB_ASSERT(AllocPairValid, alloc_i.valid |-> (int'(alloc_i.pair) < NumPairs))
  `EB_ASSERT(FreePairValid, free_i.valid |-> (int'(free_i.pair) < NumPairs))
  `EB_ASSERT(LinesWithinBuffer, count_sum <= TotalLines)
  `EB_ASSERT(NoThirdEpoch, alloc_no_slot == '0)

  for (genvar p = 0; p < NumPairs; p++) begin : gen_checks
    `EB_ASSERT(CountsAddUp, count_q[p] == committed_q[p] + open_total_q[p])
    `EB_ASSERT(OpenAddsUp, open_total_q[p] == open_cnt_q[p][0] + open_cnt_q[p][1])
    `EB_ASSERT(SlotTagsDistinct,
               (open_cnt_q[p][0] != '0) && (open_cnt_q[p][1] != '0) |->
               open_epoch_q[p][0] != open_epoch_q[p][1])
    `EB_ASSERT(
        FreeOfCommitted,
        free_hit[p] |-> (committed_q[p] + moved[p] + line_cnt_t'(alloc_to_committed[p])) != '0)
    `EB_ASSERT(OwnLimitByAlloc,
               alloc_taken[p] && !borrow_only[p] |->
               (count_q[p] < Reserved) || (count_q[p] < $past(
                   cfg_i[p].line_limit, 2
               )))
    `EB_ASSERT(BorrowLimitByAlloc,
               alloc_taken[p] && borrow_only[p] |-> borrowed_q[p] < $past(
                   cfg_i[p].borrow_limit, 2
               ))
    `EB_ASSERT(NoBorrowWhileStarved, alloc_taken[p] && borrow_only[p] |-> starved_q == '0)
  end

endmodule
