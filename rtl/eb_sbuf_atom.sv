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

    // line state, new lines and commits
    input line_t      [NumLines-1:0] lines_i,
    input alloc_req_t                alloc_i,
    input logic       [NumPairs-1:0] commit_i,
    input epoch_t     [NumPairs-1:0] commit_epoch_i,

    // commits and discards as the line state takes them, a cycle after the ports
    input logic   [NumPairs-1:0] late_commit_i,
    input epoch_t [NumPairs-1:0] late_epoch_i,
    input logic   [NumPairs-1:0] late_discard_i,

    // commits held back by another pair's lock
    output logic [NumPairs-1:0] commit_defer_o
);

  logic       [NumPairs-1:0] held_q;
  line_addr_t [NumPairs-1:0] line_q;
  logic       [NumPairs-1:0] res_q;
  line_addr_t [NumPairs-1:0] res_line_q;
  pair_t                     ptr_q;

  // a new line reaches lines_i two cycles after its allocation event
  alloc_req_t                alloc_q;
  alloc_req_t                alloc_late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= '0;
      alloc_late_q <= '0;
    end else begin
      alloc_q <= alloc_i;
      alloc_late_q <= alloc_q;
    end
  end

  // one new lock a cycle, round robin among the pairs whose line is free
  logic [NumPairs-1:0] want;
  logic grant_valid;
  pair_t grant;
  logic [NumPairs-1:0] granted;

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
    for (int p = 0; p < NumPairs; p++) begin
      granted[p] = grant_valid && (grant == pair_t'(p));
    end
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
      for (int p = 0; p < NumPairs; p++) begin
        if (granted[p]) begin
          held_q[p] <= 1'b1;
          line_q[p] <= lock_line_i[p];
        end
      end
      if (grant_valid) begin
        ptr_q <= next_pair(grant);
      end
    end
  end

  assign lock_held_o = held_q;

  // Open copies of each reserved line are read from the registered line, not from the port,
  // to keep the reservation ports off the set reads. The line state takes commits and discards a
  // cycle late, so it shows what the view of the cycle before showed when they were taken at once.
  typedef struct packed {
    logic   open;
    pair_t  owner;
    epoch_t epoch;
  } copy_t;

  line_addr_t [NumPairs-1:0] res_line_d;
  copy_t [NumPairs-1:0][NumWays-1:0] copy;

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      set_t set;
      tag_t tag;
      res_line_d[p] = res_set_i[p] ? res_line_i[p] : res_line_q[p];
      set = res_line_q[p][SetW-1:0];
      tag = res_line_q[p][LineAddrW-1:SetW];
      for (int w = 0; w < NumWays; w++) begin
        line_idx_t idx;
        idx = line_index(set, way_t'(w));
        copy[p][w] = '{
            open: (lines_i[idx].state == LnOpen) && (lines_i[idx].tag == tag),
            owner: lines_i[idx].owner,
            epoch: lines_i[idx].epoch
        };
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic alloc_hit(alloc_req_t alloc, line_addr_t line, pair_t owner,
                                     epoch_t epoch);
    return alloc.valid && ({alloc.tag, alloc.set} == line) && (alloc.pair == owner) &&
           (alloc.epoch == epoch);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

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
        for (int q = 0; q < NumPairs; q++) begin
          if ((q != p) && granted[q] && (lock_line_i[q] == res_line_q[p])) begin
            clear = 1'b1;
          end
        end
        for (int q = 0; q < NumPairs; q++) begin
          logic holds;
          holds = alloc_hit(alloc_q, res_line_q[p], pair_t'(q), commit_epoch_i[q]) ||
              alloc_hit(alloc_late_q, res_line_q[p], pair_t'(q), commit_epoch_i[q]);
          for (int w = 0; w < NumWays; w++) begin
            if (copy[p][w].open && (copy[p][w].owner == pair_t'(q)) &&
                (copy[p][w].epoch == commit_epoch_i[q])) begin
              holds = 1'b1;
            end
          end
          if ((q != p) && commit_i[q] && holds) clear = 1'b1;
        end
        res_line_q[p] <= res_line_d[p];
        if (res_set_i[p]) begin
          res_q[p] <= 1'b1;
        end else if (clear) begin
          res_q[p] <= 1'b0;
        end
      end
    end
  end

  assign res_valid_o = res_q;
  assign res_line_o  = res_line_q;

  // a lock defers every other pair that holds an uncommitted copy of the line; the flag is
  // registered, so the cycle after a grant defers every other pair, and a pair that allocated in
  // the last two cycles is deferred while another pair holds a lock
  logic [NumPairs-1:0] defer_d;
  logic [NumPairs-1:0] defer_q;
  logic grant_q;
  pair_t grant_pair_q;

  // the set of each lock is kept decoded, so its ways are read by an and-or of the lines
  logic [NumPairs-1:0][NumSets-1:0] lock_hot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_hot_q <= '0;
    end else begin
      for (int p = 0; p < NumPairs; p++) begin
        if (granted[p]) begin
          for (int set = 0; set < NumSets; set++) begin
            lock_hot_q[p][set] <= lock_line_i[p][SetW-1:0] == set_t'(set);
          end
        end
      end
    end
  end

  always_comb begin
    defer_d = '0;
    for (int p = 0; p < NumPairs; p++) begin
      for (int w = 0; w < NumWays; w++) begin
        logic [$bits(line_state_e)-1:0] state;
        pair_t owner;
        tag_t tag;
        epoch_t epoch;
        state = '0;
        owner = '0;
        tag   = '0;
        epoch = '0;
        for (int set = 0; set < NumSets; set++) begin
          state = state |
              ({$bits(line_state_e) {lock_hot_q[p][set]}} & lines_i[set*NumWays+w].state);
          owner = owner | ({PairW{lock_hot_q[p][set]}} & lines_i[set*NumWays+w].owner);
          tag = tag | ({TagW{lock_hot_q[p][set]}} & lines_i[set*NumWays+w].tag);
          epoch = epoch | ({EpochW{lock_hot_q[p][set]}} & lines_i[set*NumWays+w].epoch);
        end
        // an open copy that its late commit or discard is taking this cycle no longer defers
        for (int q = 0; q < NumPairs; q++) begin
          if ((p != q) && held_q[p] && (state == LnOpen) && (owner == pair_t'(q)) &&
              (tag == line_q[p][LineAddrW-1:SetW]) && !late_discard_i[q] &&
              !(late_commit_i[q] && (late_epoch_i[q] == epoch))) begin
            defer_d[q] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      defer_q <= '0;
      grant_q <= 1'b0;
      grant_pair_q <= '0;
    end else begin
      defer_q <= defer_d;
      grant_q <= grant_valid;
      grant_pair_q <= grant;
    end
  end

  always_comb begin
    for (int q = 0; q < NumPairs; q++) begin
      logic other_lock;
      logic new_line;
      other_lock = 1'b0;
      for (int p = 0; p < NumPairs; p++) begin
        if ((p != q) && held_q[p]) other_lock = 1'b1;
      end
      new_line = (alloc_q.valid && (alloc_q.pair == pair_t'(q))) ||
                 (alloc_late_q.valid && (alloc_late_q.pair == pair_t'(q)));
      commit_defer_o[q] = defer_q[q] || (grant_q && (grant_pair_q != pair_t'(q))) ||
                          (other_lock && new_line);
    end
  end

  for (genvar p = 0; p < NumPairs; p++) begin : g_checks
    for (genvar q = p + 1; q < NumPairs; q++) begin : g_pair
      `EB_ASSERT(LockExclusive, !(held_q[p] && held_q[q] && (line_q[p] == line_q[q])))
    end
    `EB_ASSERT(ReleaseOfHeld, lock_release_i[p] |-> held_q[p])
  end

endmodule
