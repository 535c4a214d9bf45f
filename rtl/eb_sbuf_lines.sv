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
    // epoch parity of each pair's newest line, which orders its two open copies of a line
    output logic       [NumPairs-1:0] newest_o,
    // a new line as the line state takes it, and its tag for the tag RAMs
    output alloc_req_t                alloc_late_o,
    output tag_wr_t                   tag_wr_o
);

  line_reg_t [NumLines-1:0] lines_d;
  line_reg_t [NumLines-1:0] lines_q;
  set_links_t [NumSets-1:0] links_d;
  set_links_t [NumSets-1:0] links_q;

  // a new line is written one cycle after its lookup, off the lookup's critical path
  alloc_req_t alloc_q;

  function automatic logic pair_sel(logic [NumPairs-1:0] vec, pair_t pair);
    logic hit;
    hit = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == pair) hit = vec[p];
    end
    return hit;
  endfunction

  // commits per pair and epoch parity
  logic [NumPairs-1:0][1:0] commit_hit;
  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      commit_hit[p][0] = commit_i[p] && !commit_epoch_i[p][0];
      commit_hit[p][1] = commit_i[p] && commit_epoch_i[p][0];
    end
  end

  function automatic logic commit_sel(logic [NumPairs-1:0][1:0] hit, pair_t pair, logic parity);
    logic val;
    val = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == pair) val = hit[p][parity];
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

  always_comb begin
    lines_d = lines_q;
    links_d = links_q;
    for (int s = 0; s < NumSets; s++) begin
      way_mask_t committing;
      way_mask_t settled;
      way_mask_t cleared;
      way_mask_t alloc_hit;
      committing = '0;
      settled = '0;
      cleared = '0;
      alloc_hit = '0;

      // per-set views
      for (int w = 0; w < NumWays; w++) begin
        line_state_e state;
        pair_t owner;
        state = lines_q[s*NumWays+w].state;
        owner = lines_q[s*NumWays+w].owner;
        settled[w] = is_committed(state);
        committing[w] = (state == LnOpen) &&
            commit_sel(commit_hit, owner, lines_q[s*NumWays+w].parity);
        alloc_hit[w] = alloc_q.valid && (alloc_q.set == set_t'(s)) &&
                       (alloc_q.way == way_t'(w));
        // a discard in the cycle of a commit drops only the epochs that stay uncommitted
        if ((state == LnOpen) && pair_sel(discard_i, owner) && !committing[w]) cleared[w] = 1'b1;
        if (free_valid_i && (free_line_i == line_index(set_t'(s), way_t'(w)))) cleared[w] = 1'b1;
      end

      // Same-tag links: a new line takes its set's copies, and a freed or discarded line leaves.
      // Commit order: of two lines committed in one cycle the lower pair's is the older.
      for (int a = 0; a < NumWays; a++) begin
        for (int b = a + 1; b < NumWays; b++) begin
          logic same;
          same = links_q[s].same[a][b];
          if (alloc_hit[a]) same = alloc_q.same[b];
          else if (alloc_hit[b]) same = alloc_q.same[a];
          links_d[s].same[a][b] = same && !cleared[a] && !cleared[b];
          if (committing[a] && committing[b]) begin
            links_d[s].first[a][b] = lines_q[s*NumWays+a].owner < lines_q[s*NumWays+b].owner;
          end else if (committing[b]) begin
            links_d[s].first[a][b] = settled[a];
          end else if (committing[a]) begin
            links_d[s].first[a][b] = !settled[b];
          end
        end
      end

      for (int w = 0; w < NumWays; w++) begin
        line_reg_t cur;
        line_reg_t nxt;
        line_idx_t idx;
        logic pick_hit;
        logic done_hit;
        logic pin_hit;
        logic release_hit;
        logic free_hit;
        logic front_hit;
        idx = line_index(set_t'(s), way_t'(w));
        cur = lines_q[idx];
        nxt = cur;

        // events of this line
        pick_hit = pick_valid_i && (pick_line_i == idx);
        done_hit = drain_free_valid_i && (drain_free_line_i == idx);
        pin_hit = pin_i.valid && (pin_i.set == set_t'(s)) && pin_i.ways[w];
        release_hit = release_i.valid && (release_i.set == set_t'(s)) && release_i.ways[w];
        free_hit = free_valid_i && (free_line_i == idx);
        front_hit = front_i.valid && (front_i.set == set_t'(s)) && front_i.ways[w];

        // Each event applies only in the state the units that raise it see, so the next state is
        // chosen by the current one.
        unique case (cur.state)
          LnFree: if (alloc_hit[w]) nxt.state = LnOpen;
          LnOpen: begin
            if (committing[w]) nxt.state = LnCommitted;
            else if (pair_sel(discard_i, cur.owner)) nxt.state = LnFree;
          end
          LnCommitted: if (pick_hit) nxt.state = LnDrain;
          LnDrain: if (done_hit) nxt.state = drain_free_pinned_i ? LnReleased : LnFreeing;
          LnReleased: if (release_hit && !pin_hit) nxt.state = LnFreeing;
          LnFreeing: begin
            if (free_hit) nxt.state = LnFree;
            else if (pin_hit) nxt.state = LnReleased;
          end
          default: nxt.state = LnFree;
        endcase

        if (alloc_hit[w]) begin
          nxt.owner  = alloc_q.pair;
          nxt.parity = alloc_q.epoch[0];
        end

        // the bank word holds the line from its first write
        if (alloc_hit[w]) nxt.written = 1'b0;
        if (bank_wr_i[w].valid && (bank_wr_i[w].set == set_t'(s))) nxt.written = 1'b1;

        // batch and front mean something only once the line is committed
        if (committing[w]) begin
          nxt.batch = batch_sel(commit_batch_i, cur.owner);
          nxt.front = 1'b0;
        end else if (front_hit && (cur.state == LnCommitted)) begin
          nxt.front = 1'b1;
        end

        lines_d[idx] = nxt;
      end
    end
  end

  logic [NumPairs-1:0] newest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < NumLines; l++) begin
        lines_q[l] <= '0;
      end
      links_q <= '0;
      alloc_q <= '0;
      newest_q <= '0;
    end else begin
      lines_q <= lines_d;
      links_q <= links_d;
      alloc_q <= alloc_i;
      for (int p = 0; p < NumPairs; p++) begin
        if (alloc_q.valid && (alloc_q.pair == pair_t'(p))) begin
          newest_q[p] <= alloc_q.epoch[0];
        end
      end
    end
  end

  // A committed copy of the same tag is older than a line if it was committed first. The link
  // leaves with a freed copy, so its bit clears.
  always_comb begin
    for (int s = 0; s < NumSets; s++) begin
      for (int w = 0; w < NumWays; w++) begin
        line_reg_t cur;
        way_mask_t older;
        cur = lines_q[s*NumWays+w];
        older = '0;
        for (int v = 0; v < NumWays; v++) begin
          if (v < w) begin
            older[v] = links_q[s].same[v][w] && links_q[s].first[v][w] &&
                       is_committed(lines_q[s*NumWays+v].state);
          end else if (v > w) begin
            older[v] = links_q[s].same[w][v] && !links_q[s].first[w][v] &&
                       is_committed(lines_q[s*NumWays+v].state);
          end
        end
        lines_o[s*NumWays+w] = '{
            state: cur.state,
            owner: cur.owner,
            parity: cur.parity,
            older: older,
            batch: cur.batch,
            front: cur.front,
            written: cur.written
        };
      end
    end
  end

  assign newest_o = newest_q;

  assign alloc_late_o = alloc_q;

  assign tag_wr_o = '{valid: alloc_q.valid, set: alloc_q.set, way: alloc_q.way, tag: alloc_q.tag};

  `EB_ASSERT(AllocIntoFree, alloc_q.valid |-> lines_q[line_index(alloc_q.set, alloc_q.way
                            )].state == LnFree)
  // the lookup drops every request of a pair at its discard, so no allocation meets it here
  `EB_ASSERT(AllocNotDiscarded, alloc_q.valid |-> !pair_sel(discard_i, alloc_q.pair))
  `EB_ASSERT(AllocNotCommitted, alloc_q.valid |-> !commit_sel(
                                commit_hit, alloc_q.pair, alloc_q.epoch[0]))
  `EB_ASSERT(FreeOfFreeing, free_valid_i |-> lines_q[free_line_i].state == LnFreeing)
  `EB_ASSERT(DrainFreeOfDraining,
             drain_free_valid_i |-> lines_q[drain_free_line_i].state == LnDrain)

  `EB_ASSERT(
      PickOfCommitted,
      pick_valid_i |-> (lines_q[pick_line_i].state == LnCommitted) && (lines_o[pick_line_i].older == '0))

endmodule
