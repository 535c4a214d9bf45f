`timescale 1ns / 1ps

module tb_sbuf_atom;
  import eb_pkg::*;
  import eb_sbuf_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned NumAddrs = 4;
  localparam int unsigned WaitLimit = 200;

  logic clk;
  logic rst_n;
  logic [NumPairs-1:0] lock_req;
  line_addr_t [NumPairs-1:0] lock_line;
  logic [NumPairs-1:0] lock_release;
  logic [NumPairs-1:0] lock_held;
  logic [NumPairs-1:0] res_set;
  line_addr_t [NumPairs-1:0] res_line;
  logic [NumPairs-1:0] res_clear;
  logic [NumPairs-1:0] res_valid;
  line_addr_t [NumPairs-1:0] res_held_line;
  line_t [NumLines-1:0] lines;
  tag_t tags[NumLines];
  alloc_req_t alloc;
  // a new line reaches the line state two cycles after its allocation event
  alloc_req_t pend_alloc[2];
  logic tag_req;
  set_t tag_set;
  set_t tag_set_q;
  tag_rd_t [NumWays-1:0] tag_rd;
  set_t state_set;
  line_t [NumWays-1:0] state_rd;
  logic [NumPairs-1:0] late_commit;
  epoch_t [NumPairs-1:0] late_epoch;
  logic [NumPairs-1:0] commit;
  epoch_t [NumPairs-1:0] commit_epoch;
  logic [NumPairs-1:0] defer;

  eb_sbuf_atom dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .lock_req_i    (lock_req),
      .lock_line_i   (lock_line),
      .lock_release_i(lock_release),
      .lock_held_o   (lock_held),
      .res_set_i     (res_set),
      .res_line_i    (res_line),
      .res_clear_i   (res_clear),
      .res_valid_o   (res_valid),
      .res_line_o    (res_held_line),
      .tag_req_o     (tag_req),
      .tag_set_o     (tag_set),
      .tag_i         (tag_rd),
      .state_set_o   (state_set),
      .state_i       (state_rd),
      .alloc_i       (alloc),
      .commit_i      (commit),
      .commit_epoch_i(commit_epoch),
      .late_alloc_i  (pend_alloc[1]),
      .late_commit_i (late_commit),
      .late_epoch_i  (late_epoch),
      .late_discard_i('0),
      .commit_defer_o(defer)
  );

  // the tag port answers in the next cycle, from the tags the line state shows then
  always @(posedge clk) tag_set_q <= tag_set;
  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      tag_rd[w] = '{tag: tags[{tag_set_q, way_t'(w)}], corr: 1'b0, uncorr: 1'b0, syndrome: '0};
      state_rd[w] = lines[{state_set, way_t'(w)}];
    end
  end

  initial clk = 1'b0;
  always #1 clk = !clk;

  int seed;
  int errors;
  int cycle;
  int grants;
  int defers;
  int res_clears_by_commit;
  int res_clears_by_lock;

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // two line addresses share set 1, two more sit in sets 2 and 3
  line_addr_t addrs[NumAddrs];

  function automatic line_addr_t make_addr(int set, int tag);
    return line_addr_t'({tag_t'(tag), set_t'(set)});
  endfunction

  // reference state
  bit model_res[NumPairs];
  line_addr_t model_res_line[NumPairs];
  bit model_held[NumPairs];
  line_addr_t model_line[NumPairs];
  int model_ptr;
  int waited[NumPairs];

  // the state of the cycle before, which the registered deferral view holds
  line_t [NumLines-1:0] prev_lines;
  tag_t prev_tags[NumLines];
  // the unit reads the set of a new lock or reservation first, and until then defers and clears
  // more than the rule asks
  localparam int unsigned ReadWindow = 4 * NumPairs + 4;
  int lock_age[NumPairs];
  bit prev_held[NumPairs];
  line_addr_t prev_line[NumPairs];
  int prev_grant;
  alloc_req_t alloc_hist[2];

  int extra_window[NumPairs];
  int res_age[NumPairs];
  int open_epoch[NumPairs];
  int extra_defers;

  function automatic bit open_copy(line_t [NumLines-1:0] view, tag_t view_tags[NumLines],
                                   line_addr_t a, int owner, bit any_epoch, epoch_t epoch);
    for (int w = 0; w < NumWays; w++) begin
      line_t ln;
      ln = view[{a[SetW-1:0], way_t'(w)}];
      if (ln.state == LnOpen && int'(ln.owner) == owner &&
          view_tags[{a[SetW-1:0], way_t'(w)}] == a[LineAddrW-1:SetW] &&
          (any_epoch || ln.parity == epoch[0]))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // at each edge: compare the registered outputs with the reference, then step the reference
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPairs; p++) begin
        model_res[p] = 1'b0;
        model_held[p] = 1'b0;
        waited[p] = 0;
      end
      model_ptr = 0;
      prev_lines = lines;
      prev_tags = tags;
      prev_grant = -1;
      for (int p = 0; p < NumPairs; p++) begin
        lock_age[p] = ReadWindow + 1;
        res_age[p] = ReadWindow + 1;
      end
      alloc_hist[0] = '0;
      alloc_hist[1] = '0;
      for (int p = 0; p < NumPairs; p++) prev_held[p] = 1'b0;
    end else begin
      bit want[NumPairs];
      int grant;
      bit clear[NumPairs];

      for (int p = 0; p < NumPairs; p++) begin
        bit want_defer;
        bit must_defer;
        bit other_lock;
        if (lock_held[p] !== model_held[p]) fail($sformatf("pair %0d lock %0d, expected %0d", p, lock_held[p], model_held[p]));
        if (res_valid[p] !== model_res[p]) fail($sformatf("pair %0d reservation %0d, expected %0d", p, res_valid[p], model_res[p]));
        else if (res_valid[p] && res_held_line[p] != model_res_line[p]) fail("reservation line differs");
        // the rule on the current state must always defer
        must_defer = 1'b0;
        for (int q = 0; q < NumPairs; q++) begin
          if (q != p && model_held[q] && open_copy(lines, tags, model_line[q], p, 1'b1, '0)) must_defer = 1'b1;
        end
        // the registered flag: the rule a cycle late, a fresh grant, a fresh line beside a lock
        want_defer = 1'b0;
        other_lock = 1'b0;
        for (int q = 0; q < NumPairs; q++) begin
          if (q != p && prev_held[q] && open_copy(prev_lines, prev_tags, prev_line[q], p, 1'b1, '0)) want_defer = 1'b1;
          if (q != p && model_held[q]) other_lock = 1'b1;
        end
        if (prev_grant >= 0 && prev_grant != p) want_defer = 1'b1;
        for (int k = 0; k < 2; k++) begin
          if (other_lock && alloc_hist[k].valid && int'(alloc_hist[k].pair) == p) want_defer = 1'b1;
        end
        if (must_defer && !defer[p]) fail($sformatf("pair %0d not deferred by another pair's lock", p));
        if (defer[p] && !want_defer) begin
          bit reading;
          reading = 1'b0;
          for (int q = 0; q < NumPairs; q++) begin
            if (q != p && (model_held[q] || prev_held[q]) && lock_age[q] <= ReadWindow) reading = 1'b1;
            if (q != p && res_age[q] <= ReadWindow) reading = 1'b1;
          end
          if (reading) want_defer = 1'b1;
        end
        if (defer[p] !== want_defer) fail($sformatf("pair %0d deferral %0d, expected %0d", p, defer[p], want_defer));
        if (defer[p]) defers++;
        if (defer[p] && !must_defer) extra_defers++;
        for (int q = p + 1; q < NumPairs; q++) begin
          if (model_held[p] && model_held[q] && model_line[p] == model_line[q]) fail("two pairs hold the lock of one line");
        end
      end

      // one new lock a cycle, round robin from the pair after the last grant
      grant = -1;
      for (int p = 0; p < NumPairs; p++) begin
        want[p] = lock_req[p] && !model_held[p];
        for (int q = 0; q < NumPairs; q++) begin
          if (q != p && model_held[q] && model_line[q] == lock_line[p]) want[p] = 1'b0;
        end
      end
      for (int k = 0; k < NumPairs; k++) begin
        int p;
        p = (model_ptr + k) % NumPairs;
        if (grant < 0 && want[p]) grant = p;
      end
      for (int p = 0; p < NumPairs; p++) begin
        if (want[p] && grant != p) waited[p]++;
        else waited[p] = 0;
        if (waited[p] > WaitLimit) fail($sformatf("pair %0d waits for a free lock", p));
      end

      // reservations
      for (int p = 0; p < NumPairs; p++) begin
        clear[p] = res_clear[p];
        if (grant >= 0 && grant != p && lock_line[grant] == model_res_line[p]) begin
          if (model_res[p] && !res_set[p]) res_clears_by_lock++;
          clear[p] = 1'b1;
        end
        // open copies in the line state of this cycle, and lines allocated in the two cycles
        // before
        for (int q = 0; q < NumPairs; q++) begin
          bit holds;
          holds = open_copy(lines, tags, model_res_line[p], q, 1'b0, commit_epoch[q]);
          for (int k = 0; k < 2; k++) begin
            if (alloc_hist[k].valid && {alloc_hist[k].tag, alloc_hist[k].set} == model_res_line[p] &&
                int'(alloc_hist[k].pair) == q && alloc_hist[k].epoch == commit_epoch[q])
              holds = 1'b1;
          end
          if (q != p && commit[q] && holds) begin
            if (model_res[p] && !res_set[p]) res_clears_by_commit++;
            clear[p] = 1'b1;
          end
        end
      end
      for (int p = 0; p < NumPairs; p++) begin
        bit other_commit;
        other_commit = 1'b0;
        for (int q = 0; q < NumPairs; q++) if (q != p && commit[q]) other_commit = 1'b1;
        if (res_set[p]) begin
          res_age[p] = 0;
        end else if (res_age[p] <= ReadWindow + 1) begin
          res_age[p]++;
        end
        if (lock_age[p] <= ReadWindow) lock_age[p]++;
        prev_held[p] = model_held[p];
        prev_line[p] = model_line[p];
      end
      // the late commits of this cycle close their lines before the registered flag is formed
      prev_lines = lines;
      prev_tags = tags;
      for (int l = 0; l < NumLines; l++) begin
        if (prev_lines[l].state == LnOpen && late_commit[prev_lines[l].owner] &&
            late_epoch[prev_lines[l].owner][0] == prev_lines[l].parity)
          prev_lines[l].state = LnCommitted;
      end
      prev_grant = grant;
      alloc_hist[1] = alloc_hist[0];
      alloc_hist[0] = alloc;
      for (int p = 0; p < NumPairs; p++) begin
        if (res_set[p]) begin
          model_res[p] = 1'b1;
          model_res_line[p] = res_line[p];
        end else if (clear[p]) begin
          model_res[p] = 1'b0;
        end
        if (lock_release[p]) model_held[p] = 1'b0;
      end
      if (grant >= 0) begin
        lock_age[grant] = 0;
        model_held[grant] = 1'b1;
        model_line[grant] = lock_line[grant];
        model_ptr = (grant + 1) % NumPairs;
        grants++;
      end
    end
  end

  // stimulus, driven at the falling edge
  task automatic drive();
    for (int p = 0; p < NumPairs; p++) begin
      lock_release[p] = model_held[p] && ($urandom_range(0, 7) == 0);
      if (!lock_req[p] || lock_held[p]) begin
        lock_req[p] = !model_held[p] && ($urandom_range(0, 3) == 0);
        lock_line[p] = addrs[$urandom_range(0, NumAddrs - 1)];
      end
      if (model_held[p]) lock_req[p] = 1'b0;
      res_set[p] = ($urandom_range(0, 15) == 0);
      res_line[p] = addrs[$urandom_range(0, NumAddrs - 1)];
      res_clear[p] = !res_set[p] && ($urandom_range(0, 31) == 0);
    end
    // the line state takes a commit a cycle after the port and closes its open lines a cycle
    // after that; each commit names the pair's open epoch, which then moves on
    for (int l = 0; l < NumLines; l++) begin
      if (lines[l].state == LnOpen && late_commit[lines[l].owner] &&
          late_epoch[lines[l].owner][0] == lines[l].parity)
        lines[l].state = LnCommitted;
    end
    late_commit = commit;
    late_epoch = commit_epoch;
    for (int p = 0; p < NumPairs; p++) begin
      // a deferred pair does not commit
      commit[p] = ($urandom_range(0, 5) == 0) && !defer[p];
      commit_epoch[p] = epoch_t'(open_epoch[p]);
      if (commit[p]) open_epoch[p] = (open_epoch[p] + 1) % 16;
    end

    // allocations land two cycles after their event
    if (pend_alloc[1].valid) begin
      line_t ln;
      ln = '0;
      ln.state = LnOpen;
      ln.owner = pend_alloc[1].pair;
      ln.parity = pend_alloc[1].epoch[0];
      lines[{pend_alloc[1].set, pend_alloc[1].way}] = ln;
      tags[{pend_alloc[1].set, pend_alloc[1].way}] = pend_alloc[1].tag;
    end
    pend_alloc[1] = pend_alloc[0];
    pend_alloc[0] = '0;

    // reshape the ways of the sets in use; a way opens only through an allocation and closes
    // only through a commit
    alloc = '0;
    for (int s = 1; s <= 3; s++) begin
      for (int w = 0; w < NumWays; w++) begin
        if ($urandom_range(0, 7) == 0) begin
          line_t ln;
          tag_t tag;
          ln = '0;
          ln.state = ($urandom_range(0, 2) == 0) ? LnFree : LnOpen;
          ln.owner = pair_t'($urandom_range(0, NumPairs - 1));
          ln.parity = open_epoch[ln.owner][0];
          tag = tag_t'($urandom_range(1, 2));
          if (ln.state != LnOpen) begin
            if (lines[{set_t'(s), way_t'(w)}].state != LnOpen) lines[{set_t'(s), way_t'(w)}] = ln;
          end else if (!alloc.valid) begin
            alloc = '{valid: 1'b1, pair: ln.owner, set: set_t'(s), way: way_t'(w), tag: tag,
                      epoch: epoch_t'(open_epoch[ln.owner]), same: '0, beat: '0};
          end
        end
      end
    end
    pend_alloc[0] = alloc;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_sbuf_atom: seed %0d, %0d pairs", seed, NumPairs);
    errors = 0;
    cycle = 0;
    addrs[0] = make_addr(1, 1);
    addrs[1] = make_addr(1, 2);
    addrs[2] = make_addr(2, 1);
    addrs[3] = make_addr(3, 2);
    lines = '0;
    for (int l = 0; l < NumLines; l++) tags[l] = '0;
    late_commit = '0;
    late_epoch = '0;
    for (int p = 0; p < NumPairs; p++) open_epoch[p] = 0;
    alloc = '0;
    pend_alloc[0] = '0;
    pend_alloc[1] = '0;
    lock_req = '0;
    lock_line = '0;
    lock_release = '0;
    res_set = '0;
    res_line = '0;
    res_clear = '0;
    commit = '0;
    commit_epoch = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles) begin
      @(negedge clk);
      cycle++;
      drive();
    end
    @(negedge clk);
    lock_req = '0;
    if (grants == 0 || defers == 0 || res_clears_by_commit == 0 || res_clears_by_lock == 0)
      fail($sformatf("too little happened: %0d grants, %0d deferred cycles, %0d and %0d reservation clears",
                     grants, defers, res_clears_by_commit, res_clears_by_lock));
    $display("tb_sbuf_atom: %0d grants, %0d deferred cycles (%0d beyond the rule), %0d reservations cleared by commits, %0d by locks",
             grants, defers, extra_defers, res_clears_by_commit, res_clears_by_lock);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

endmodule
