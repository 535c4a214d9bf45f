`include "eb_assert.svh"

module eb_sbuf_lines
  import eb_pkg::*;
  import eb_sbuf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input alloc_req_t                alloc_i,
    input logic       [NumPairs-1:0] commit_i,
    input epoch_t     [NumPairs-1:0] commit_epoch_i,
    input batch_t     [NumPairs-1:0] commit_batch_i,
    input logic       [NumPairs-1:0] discard_i,
    input logic                      pick_valid_i,
    input line_idx_t                 pick_line_i,
    input logic                      drain_free_valid_i,
    input line_idx_t                 drain_free_line_i,
    input logic                      drain_free_pinned_i,
    input set_ways_t                 pin_i,
    input set_ways_t                 release_i,
    input set_ways_t                 front_i,
    input logic                      free_valid_i,
    input line_idx_t                 free_line_i,
    input bank_wr_t   [ NumWays-1:0] bank_wr_i,

    output line_t      [NumLines-1:0] lines_o,
    // a new line as the line state takes it, and its tag for the tag RAMs
    output alloc_req_t                alloc_late_o,
    output tag_wr_t                   tag_wr_o
);

  line_t [NumLines-1:0] lines_d;
  line_t [NumLines-1:0] lines_q;

  // a new line is written one cycle after its lookup, off the lookup's critical path
  alloc_req_t alloc_q;
  logic alloc_dropped;

  function automatic logic pair_sel(logic [NumPairs-1:0] vec, pair_t pair);
    logic hit;
    hit = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == pair) hit = vec[p];
    end
    return hit;
  endfunction

  function automatic epoch_t epoch_sel(epoch_t [NumPairs-1:0] vec, pair_t pair);
    epoch_t val;
    val = '0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == pair) val = vec[p];
    end
    return val;
  endfunction

  function automatic batch_t batch_sel(batch_t [NumPairs-1:0] vec, pair_t pair);
    batch_t val;
    val = '0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == pair) val = vec[p];
    end
    return val;
  endfunction

  function automatic logic is_committed(line_state_e state);
    return state inside {LnCommitted, LnDrain, LnReleased, LnFreeing};
  endfunction

  // the discard arrives a cycle late, so it drops a line allocated in the cycle of the discard
  // at the port
  assign alloc_dropped = pair_sel(discard_i, alloc_q.pair);

  always_comb begin
    lines_d = lines_q;
    for (int s = 0; s < NumSets; s++) begin
      way_mask_t committing;
      way_mask_t settled;
      way_mask_t cleared;
      committing = '0;
      settled = '0;
      cleared = '0;

      // per-set views
      for (int w = 0; w < NumWays; w++) begin
        line_state_e state;
        pair_t owner;
        state = lines_q[s*NumWays+w].state;
        owner = lines_q[s*NumWays+w].owner;
        settled[w] = is_committed(state);
        committing[w] = (state == LnOpen) && pair_sel(commit_i, owner) &&
            (epoch_sel(commit_epoch_i, owner) == lines_q[s*NumWays+w].epoch);
        // a discard in the cycle of a commit drops only the epochs that stay uncommitted
        if ((state == LnOpen) && pair_sel(discard_i, owner) && !committing[w]) cleared[w] = 1'b1;
        if (free_valid_i && (free_line_i == line_index(set_t'(s), way_t'(w)))) cleared[w] = 1'b1;
      end

      for (int w = 0; w < NumWays; w++) begin
        line_t cur;
        line_t nxt;
        line_idx_t idx;
        way_mask_t older_src;
        idx = line_index(set_t'(s), way_t'(w));
        cur = lines_q[idx];
        nxt = cur;

        // new line and same-tag links
        if (alloc_q.valid && !alloc_dropped && (alloc_q.set == set_t'(s))) begin
          if (alloc_q.way == way_t'(w)) begin
            nxt.state = LnOpen;
            nxt.owner = alloc_q.pair;
            nxt.epoch = alloc_q.epoch;
            nxt.same  = alloc_q.same;
            nxt.older = '0;
            nxt.batch = '0;
            nxt.front = 1'b0;
            nxt.written = 1'b0;
          end else if (alloc_q.same[w]) begin
            nxt.same[alloc_q.way] = 1'b1;
          end
        end

        // drain pick
        if (pick_valid_i && (pick_line_i == idx)) nxt.state = LnDrain;

        // write response and pins
        if (drain_free_valid_i && (drain_free_line_i == idx) && (cur.state == LnDrain)) begin
          nxt.state = drain_free_pinned_i ? LnReleased : LnFreeing;
        end
        if (pin_i.valid && (pin_i.set == set_t'(s)) && pin_i.ways[w]) begin
          if (cur.state == LnFreeing) nxt.state = LnReleased;
        end else if (release_i.valid && (release_i.set == set_t'(s)) && release_i.ways[w]) begin
          if (cur.state == LnReleased) nxt.state = LnFreeing;
        end
        if (free_valid_i && (free_line_i == idx)) nxt.state = LnFree;

        if (bank_wr_i[w].valid && (bank_wr_i[w].set == set_t'(s))) nxt.written = 1'b1;

        // refused set moves to the front
        if (front_i.valid && (front_i.set == set_t'(s)) && front_i.ways[w] &&
            (cur.state == LnCommitted)) begin
          nxt.front = 1'b1;
        end

        // flash commit and discard
        // copies committed in one cycle are ordered by pair, lower first
        older_src = '0;
        for (int v = 0; v < NumWays; v++) begin
          if (v != w) begin
            older_src[v] = settled[v] ||
                           (committing[v] && (lines_q[s*NumWays+v].owner < cur.owner));
          end
        end
        if (committing[w]) begin
          nxt.state = LnCommitted;
          nxt.batch = batch_sel(commit_batch_i, cur.owner);
          nxt.front = 1'b0;
          nxt.older = cur.same & older_src;
        end

        if ((cur.state == LnOpen) && pair_sel(discard_i, cur.owner) && !committing[w]) begin
          nxt.state = LnFree;
        end

        nxt.same = nxt.same & ~cleared;
        nxt.older = nxt.older & ~cleared;
        lines_d[idx] = nxt;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < NumLines; l++) begin
        lines_q[l] <= '0;
      end
      alloc_q <= '0;
    end else begin
      lines_q <= lines_d;
      alloc_q <= alloc_i;
    end
  end

  assign lines_o = lines_q;

  always_comb begin
    alloc_late_o = alloc_q;
    alloc_late_o.valid = alloc_q.valid && !alloc_dropped;
  end

  assign tag_wr_o = '{valid: alloc_q.valid, set: alloc_q.set, way: alloc_q.way, tag: alloc_q.tag};

  `EB_ASSERT(AllocIntoFree, alloc_q.valid |-> lines_q[line_index(alloc_q.set, alloc_q.way
                            )].state == LnFree)
  `EB_ASSERT(AllocNotCommitted, alloc_q.valid |-> !(pair_sel(commit_i, alloc_q.pair) && (epoch_sel(
                                commit_epoch_i, alloc_q.pair) == alloc_q.epoch)))
  `EB_ASSERT(FreeOfFreeing, free_valid_i |-> lines_q[free_line_i].state == LnFreeing)
  `EB_ASSERT(DrainFreeOfDraining,
             drain_free_valid_i |-> lines_q[drain_free_line_i].state == LnDrain)

  `EB_ASSERT(
      PickOfCommitted,
      pick_valid_i |-> (lines_q[pick_line_i].state == LnCommitted) && (lines_q[pick_line_i].older == '0))

endmodule
