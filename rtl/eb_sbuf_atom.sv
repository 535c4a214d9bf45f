`include "eb_assert.svh"

module eb_sbuf_atom
  import eb_pkg::*;
  import eb_sbuf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // line locks of shared atomics, one per pair
    input  logic       [NumPairs-1:0] lock_req_i,
    input  line_addr_t [NumPairs-1:0] lock_line_i,
    input  logic       [NumPairs-1:0] lock_release_i,
    output logic       [NumPairs-1:0] lock_held_o,

    // reservations of shared exclusives, one per pair
    input  logic       [NumPairs-1:0] res_set_i,
    input  line_addr_t [NumPairs-1:0] res_line_i,
    input  logic       [NumPairs-1:0] res_clear_i,
    output logic       [NumPairs-1:0] res_valid_o,
    output line_addr_t [NumPairs-1:0] res_line_o,

    // line state and commits
    input line_t  [NumLines-1:0] lines_i,
    input logic   [NumPairs-1:0] commit_i,
    input epoch_t [NumPairs-1:0] commit_epoch_i,

    // commits held back by another pair's lock
    output logic [NumPairs-1:0] commit_defer_o
);

  logic       [NumPairs-1:0] held_q;
  line_addr_t [NumPairs-1:0] line_q;
  logic       [NumPairs-1:0] res_q;
  line_addr_t [NumPairs-1:0] res_line_q;
  pair_t                     ptr_q;

  // uncommitted lines of a pair with a given address
  function automatic logic holds_open(line_t [NumLines-1:0] lines, line_addr_t line, pair_t owner,
                                      logic match_epoch, epoch_t epoch);
    logic found;
    set_t set;
    tag_t tag;
    found = 1'b0;
    set   = line[SetW-1:0];
    tag   = line[LineAddrW-1:SetW];
    for (int w = 0; w < NumWays; w++) begin
      line_idx_t idx;
      idx = line_index(set, way_t'(w));
      if ((lines[idx].state == LnOpen) && (lines[idx].owner == owner) && (lines[idx].tag == tag) &&
          (!match_epoch || (lines[idx].epoch == epoch))) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // one new lock a cycle, round robin among the pairs whose line is free
  logic [NumPairs-1:0] want;
  logic grant_valid;
  pair_t grant;

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      want[p] = lock_req_i[p] && !held_q[p];
      for (int q = 0; q < NumPairs; q++) begin
        if ((q != p) && held_q[q] && (line_q[q] == lock_line_i[p])) begin
          want[p] = 1'b0;
        end
      end
    end
    grant_valid = |want;
    grant = rr_pair(want, ptr_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      line_q <= '0;
      ptr_q  <= '0;
    end else begin
      for (int p = 0; p < NumPairs; p++) begin
        if (lock_release_i[p]) begin
          held_q[p] <= 1'b0;
        end
      end
      if (grant_valid) begin
        held_q[grant] <= 1'b1;
        line_q[grant] <= lock_line_i[grant];
        ptr_q <= next_pair(grant);
      end
    end
  end

  assign lock_held_o = held_q;

  // reservations: cleared by the owner, by another pair's lock on the line and by another pair's
  // commit of an epoch that holds the line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_q      <= '0;
      res_line_q <= '0;
    end else begin
      for (int p = 0; p < NumPairs; p++) begin
        logic clear;
        clear = res_clear_i[p];
        if (grant_valid && (grant != pair_t'(p)) && (lock_line_i[grant] == res_line_q[p])) begin
          clear = 1'b1;
        end
        for (int q = 0; q < NumPairs; q++) begin
          if ((q != p) && commit_i[q] && holds_open(
                  lines_i, res_line_q[p], pair_t'(q), 1'b1, commit_epoch_i[q]
              )) begin
            clear = 1'b1;
          end
        end
        if (res_set_i[p]) begin
          res_q[p]      <= 1'b1;
          res_line_q[p] <= res_line_i[p];
        end else if (clear) begin
          res_q[p] <= 1'b0;
        end
      end
    end
  end

  assign res_valid_o = res_q;
  assign res_line_o  = res_line_q;

  // a lock defers every other pair that holds an uncommitted copy of the line
  always_comb begin
    commit_defer_o = '0;
    for (int q = 0; q < NumPairs; q++) begin
      for (int p = 0; p < NumPairs; p++) begin
        if ((p != q) && held_q[p] && holds_open(lines_i, line_q[p], pair_t'(q), 1'b0, '0)) begin
          commit_defer_o[q] = 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < NumPairs; p++) begin : g_checks
    for (genvar q = p + 1; q < NumPairs; q++) begin : g_pair
      `EB_ASSERT(LockExclusive, !(held_q[p] && held_q[q] && (line_q[p] == line_q[q])))
    end
    `EB_ASSERT(ReleaseOfHeld, lock_release_i[p] |-> held_q[p])
  end

endmodule
