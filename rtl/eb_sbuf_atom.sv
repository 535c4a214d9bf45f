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

    // set reads through the lookup's tag port, answered in the next cycle
    output logic                   tag_req_o,
    output set_t                   tag_set_o,
    input  tag_rd_t [NumWays-1:0] tag_i,

    // set-indexed port of the line state, read in the cycle the tags arrive
    output logic                   state_re_o,
    output set_t                   state_set_o,
    input  line_t   [NumWays-1:0] state_i,

    // new lines and commits
    input alloc_req_t                alloc_i,
    input logic       [NumPairs-1:0] commit_i,
    input epoch_t     [NumPairs-1:0] commit_epoch_i,

    // line state changes as the line flops take them, a cycle after the ports
    input alloc_req_t                late_alloc_i,
    input logic       [NumPairs-1:0] late_commit_i,
    input epoch_t     [NumPairs-1:0] late_epoch_i,
    input logic       [NumPairs-1:0] late_discard_i,

    // commits held back by another pair's lock
    output logic [NumPairs-1:0] commit_defer_o
);

  // one watch per reservation and per lock
  localparam int unsigned NumWatch = 2 * NumPairs;
  localparam int unsigned WatchW = $clog2(NumWatch);

  // an open copy keeps the parity of its epoch, like the line state
  typedef struct packed {
    logic  open;
    pair_t owner;
    logic  parity;
  } copy_t;

  typedef struct packed {
    logic                      pend;
    logic                      ready;
    line_addr_t                line;
    copy_t [NumWays-1:0]       copy;
  } watch_t;

  logic       [NumPairs-1:0] held_q;
  line_addr_t [NumPairs-1:0] line_q;
  logic       [NumPairs-1:0] res_q;
  line_addr_t [NumPairs-1:0] res_line_q;
  pair_t                     ptr_q;
  watch_t     [NumWatch-1:0] watch_q;
  watch_t     [NumWatch-1:0] watch_d;

  // a new line reaches the line state two cycles after its allocation event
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

  // set reads, one a cycle, lowest watch first
  logic read_q;
  logic [WatchW-1:0] read_watch_q;
  logic read_valid;
  logic [WatchW-1:0] read_watch;
  line_addr_t read_line_q;

  always_comb begin
    read_valid = 1'b0;
    read_watch = '0;
    for (int i = NumWatch - 1; i >= 0; i--) begin
      if (watch_q[i].pend && !(read_q && (read_watch_q == WatchW'(i)))) begin
        read_valid = 1'b1;
        read_watch = WatchW'(i);
      end
    end
  end

  assign tag_req_o = read_valid;
  assign tag_set_o = watch_q[read_watch].line[SetW-1:0];
  assign state_re_o = read_q;
  assign state_set_o = read_line_q[SetW-1:0];

  // verilator lint_off UNUSEDSIGNAL
  // The copies of each watched line follow the line state: an allocation in the set opens or
  // closes a way, and the late commits and discards close open ways of their epochs.
  function automatic copy_t [NumWays-1:0] step_copies(
      copy_t [NumWays-1:0] copy, line_addr_t line, alloc_req_t alloc, logic [NumPairs-1:0] commit,
      epoch_t [NumPairs-1:0] epoch, logic [NumPairs-1:0] discard);
    copy_t [NumWays-1:0] res;
    res = copy;
    for (int w = 0; w < NumWays; w++) begin
      if (pair_bit(discard, copy[w].owner)) res[w].open = 1'b0;
      for (int p = 0; p < NumPairs; p++) begin
        if ((copy[w].owner == pair_t'(p)) && commit[p] && (epoch[p][0] == copy[w].parity)) begin
          res[w].open = 1'b0;
        end
      end
      if (alloc.valid && (alloc.set == line[SetW-1:0]) && (alloc.way == way_t'(w))) begin
        res[w] = '{
            open: alloc.tag == line[LineAddrW-1:SetW],
            owner: alloc.pair,
            parity: alloc.epoch[0]
        };
      end
    end
    return res;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    watch_d = watch_q;
    for (int i = 0; i < NumWatch; i++) begin
      copy_t [NumWays-1:0] base;
      base = watch_q[i].copy;
      if (read_q && (read_watch_q == WatchW'(i)) && watch_q[i].pend &&
          (read_line_q == watch_q[i].line)) begin
        for (int w = 0; w < NumWays; w++) begin
          base[w] = '{
              open: (state_i[w].state == LnOpen) && !tag_i[w].uncorr &&
                    (tag_i[w].tag == watch_q[i].line[LineAddrW-1:SetW]),
              owner: state_i[w].owner,
              parity: state_i[w].parity
          };
        end
        watch_d[i].pend  = 1'b0;
        watch_d[i].ready = 1'b1;
      end
      watch_d[i].copy = step_copies(
        base,
        watch_q[i].line,
        late_alloc_i,
        late_commit_i,
        late_epoch_i,
        late_discard_i
      );
    end

    // a new line starts a new read
    for (int p = 0; p < NumPairs; p++) begin
      if (res_set_i[p]) begin
        watch_d[p].pend  = 1'b1;
        watch_d[p].ready = 1'b0;
        watch_d[p].line  = res_line_i[p];
      end
      if (granted[p]) begin
        watch_d[NumPairs+p].pend  = 1'b1;
        watch_d[NumPairs+p].ready = 1'b0;
        watch_d[NumPairs+p].line  = lock_line_i[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q <= '0;
      read_q <= 1'b0;
      read_watch_q <= '0;
      read_line_q <= '0;
    end else begin
      watch_q <= watch_d;
      read_q <= read_valid;
      read_watch_q <= read_watch;
      read_line_q <= watch_q[read_watch].line;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic alloc_hit(alloc_req_t alloc, line_addr_t line, pair_t owner,
                                     epoch_t epoch);
    return alloc.valid && ({alloc.tag, alloc.set} == line) && (alloc.pair == owner) &&
           (alloc.epoch == epoch);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Reservations are cleared by the owner, by another pair's lock on the line and by another
  // pair's commit of an epoch that holds the line. Other pairs' commits are deferred until the
  // reserved set has been read, so none is missed.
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
            if (watch_q[p].ready && watch_q[p].copy[w].open && (watch_q[p].copy[w].owner == pair_t'(q)) &&
                (watch_q[p].copy[w].parity == commit_epoch_i[q][0])) begin
              holds = 1'b1;
            end
          end
          if ((q != p) && commit_i[q] && holds) clear = 1'b1;
        end
        if (res_set_i[p]) begin
          res_q[p] <= 1'b1;
          res_line_q[p] <= res_line_i[p];
        end else if (clear) begin
          res_q[p] <= 1'b0;
        end
      end
    end
  end

  assign res_valid_o = res_q;
  assign res_line_o  = res_line_q;

  // A lock defers every other pair that holds an uncommitted copy of the line. The flag is
  // registered, so every other pair is also deferred while the lock's set is read, and a pair
  // that allocated in the last two cycles is deferred while another pair holds a lock. A
  // reservation defers every other pair while its set is read.
  logic [NumPairs-1:0] defer_d;
  logic [NumPairs-1:0] defer_q;

  always_comb begin
    defer_d = '0;
    for (int p = 0; p < NumPairs; p++) begin
      logic lock_ready;
      copy_t [NumWays-1:0] lock;
      lock_ready = watch_q[NumPairs+p].ready;
      lock = watch_q[NumPairs+p].copy;
      for (int q = 0; q < NumPairs; q++) begin
        if ((p != q) && held_q[p] && !lock_ready) defer_d[q] = 1'b1;
      end
      for (int w = 0; w < NumWays; w++) begin
        for (int q = 0; q < NumPairs; q++) begin
          if ((p != q) && held_q[p] && lock[w].open && (lock[w].owner == pair_t'(q)) &&
              !late_discard_i[q] && !(late_commit_i[q] && (late_epoch_i[q][0] == lock[w].parity)))
          begin
            defer_d[q] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) defer_q <= '0;
    else defer_q <= defer_d;
  end

  always_comb begin
    for (int q = 0; q < NumPairs; q++) begin
      logic other_lock;
      logic other_reading;
      logic new_line;
      other_lock = 1'b0;
      other_reading = 1'b0;
      for (int p = 0; p < NumPairs; p++) begin
        if ((p != q) && held_q[p]) other_lock = 1'b1;
        if ((p != q) && held_q[p] && !watch_q[NumPairs+p].ready) other_reading = 1'b1;
        if ((p != q) && res_q[p] && !watch_q[p].ready) other_reading = 1'b1;
      end
      new_line = (alloc_q.valid && (alloc_q.pair == pair_t'(q))) ||
                 (alloc_late_q.valid && (alloc_late_q.pair == pair_t'(q)));
      commit_defer_o[q] = defer_q[q] || other_reading || (other_lock && new_line);
    end
  end

  for (genvar p = 0; p < NumPairs; p++) begin : g_checks
    for (genvar q = p + 1; q < NumPairs; q++) begin : g_pair
      `EB_ASSERT(LockExclusive, !(held_q[p] && held_q[q] && (line_q[p] == line_q[q])))
    end
    `EB_ASSERT(ReleaseOfHeld, lock_release_i[p] |-> held_q[p])
    `EB_ASSERT(HeldLockWatched, held_q[p] |-> (watch_q[NumPairs+p].line == line_q[p]))
  end

endmodule
