  localparam int unsigned Uc2FencedAfter = MaxRetries + 1;
  localparam real ScatterLinesFour = 20.0;
  localparam real ScatterLinesThree = 65.0;
  localparam int unsigned BorrowSeen = 32;

  // new lines per epoch at the main core's write port
  bit              count_lines;
  bit              epoch_lines    [NumPairs][longint unsigned];
  longint unsigned lines_sum      [NumPairs][2];
  longint unsigned lines_epochs   [NumPairs][2];
  longint unsigned writes_taken   [NumPairs][2];
  longint unsigned phase_cycles   [2];

  initial count_lines = 0;

  always @(posedge clk) begin
    if (rst_n && count_lines) begin
      for (int p = 0; p < NumPairs; p++) begin
        int unsigned phase;
        // phase 1 once pair 0 has failed its replays and is fenced
        phase = (halts_seen[0] >= Uc2FencedAfter) ? 1 : 0;
        if (p == 0) phase_cycles[phase]++;
        if (ctrl_out[2*p].halt) epoch_lines[p].delete();
        else if (core_req[2*p].aw_valid && core_rsp[2*p].aw_ready) begin
          epoch_lines[p][longint'(core_req[2*p].aw.addr) >> LineOffW] = 1;
          writes_taken[p][phase]++;
        end
        if (ctrl_in[2*p].marker) begin
          lines_sum[p][phase] += epoch_lines[p].num();
          lines_epochs[p][phase]++;
          epoch_lines[p].delete();
        end
      end
    end
  end

  function automatic real mean_lines(int unsigned p, int unsigned phase);
    return lines_epochs[p][phase] == 0 ? 0.0 :
        real'(lines_sum[p][phase]) / real'(lines_epochs[p][phase]);
  endfunction

  // use case 2 with single-beat stores to scattered lines (design review DR-19)
  task automatic uc2_scatter_test();
    logic [31:0] status;
    if (NumPairs < 4) begin
      fail("use case 2 needs four pairs");
      return;
    end
    select_pairs("scatter", NumPairs);
    program_of[0] = "sameline";
    weight_of[1] = 4;
    weight_of[2] = 2;
    weight_of[3] = 1;
    line_limit_of[0] = 64;
    line_limit_of[1] = 256;
    line_limit_of[2] = 128;
    line_limit_of[3] = 64;
    fault_kind[0] = FaultCkpt;
    fault_point[0] = 1;
    fault_bit[0] = 5;
    fault_every[0] = 1;
    for (int p = 0; p < NumPairs; p++)
      for (int phase = 0; phase < 2; phase++) begin
        lines_sum[p][phase] = 0;
        lines_epochs[p][phase] = 0;
        writes_taken[p][phase] = 0;
        phase_cycles[phase] = 0;
      end
    load_programs();
    do_reset(5);
    @(posedge clk);
    configure();
    clear_marks();
    count_lines = 1;
    start_cores();
    check_fairness();
    pair_on[0] = 0;
    wait_done();
    pair_on[0] = 1;
    count_lines = 0;
    for (int p = 1; p < NumPairs; p++) void'(refs[p].compare_image(memory));
    u_apb.read(pair_reg(0, OffStatus), status);
    if (!status[1]) fail($sformatf("pair 0 not fenced, status 0x%08h", status));

    // the set rule's figures of the Performance section
    for (int p = 1; p < NumPairs; p++) begin
      $display(
          "pair %0d: %.1f new lines per epoch over %0d epochs with four active pairs (about %.0f), %.1f over %0d epochs with three (about %.0f), early closes %0d",
          p, mean_lines(p, 0), lines_epochs[p][0], ScatterLinesFour, mean_lines(p, 1),
          lines_epochs[p][1], ScatterLinesThree, refs[p].early_closes);
      $display("pair %0d: commit bound %.2f lines per cycle at one %0d-word checkpoint per epoch, writes taken %.3f per cycle with three active pairs, weight share %.3f beats per cycle",
               p, mean_lines(p, 1) / real'(CkptWords), CkptWords,
               phase_cycles[1] == 0 ? 0.0 : real'(writes_taken[p][1]) / real'(phase_cycles[1]),
               real'(weight_of[p]) / real'(weight_of[1] + weight_of[2] + weight_of[3]));
      if (refs[p].early_closes == 0)
        fail($sformatf("pair %0d: no epoch closed before its budget, the set rule was not met", p));
    end
  endtask

  // quota: three pairs fill the buffer, the last lines borrowed from the reservation of pair 0,
  // which is enabled but idle; its demand then starves it until the borrowed lines return, within
  // the bound that the property checker holds the run to
  task automatic starve_test();
    logic [31:0] status;
    longint unsigned start, demand_at, starved_at;
    int unsigned held, held_max;
    if (NumPairs < 4) begin
      fail("the starve run needs four pairs");
      return;
    end
    select_pairs("stream", NumPairs);
    for (int p = 1; p < NumPairs; p++) begin
      program_of[p] = "stream_long";
      budget[p] = 16384;
      line_limit_of[p] = NumLines;
    end
    mgr_lat_max = 1000;
    start_run();
    for (int p = 1; p < NumPairs; p++) begin
      u_apb.write(pair_reg(p, OffBorrow), 32'h0001_0000 | 32'(ResvLines));
      u_apb.write(pair_reg(p, OffPairHeadroom), 0);
    end
    clear_marks();
    for (int p = 1; p < NumPairs; p++) begin
      core_run[2*p]   = 1;
      core_run[2*p+1] = 1;
    end

    // the buffer fills while the manager port is slow
    start = cycle;
    held_max = 0;
    do begin
      repeat (16) @(posedge clk);
      held = 0;
      for (int p = 1; p < NumPairs; p++) begin
        u_apb.read(pair_reg(p, OffStatus), status);
        held += status[26:16];
      end
      if (held > held_max) held_max = held;
    end while (held < NumLines && cycle - start < 60000);
    $display("[%0d] pairs 1 to 3 hold %0d lines", cycle, held);
    if (held < NumLines) begin
      fail($sformatf("test setup: the buffer never filled, at most %0d lines held", held_max));
      finish_test();
    end

    // the demand of pair 0
    demand_at  = cycle;
    starved_at = 0;
    core_run[0] = 1;
    core_run[1] = 1;
    while (cycle - demand_at < 4000 && starved_at == 0) begin
      @(posedge clk);
      if (u_dut.u_quota.starved_q[0]) starved_at = cycle;
    end
    if (starved_at == 0) fail("test setup: pair 0 was never starved");
    else $display("[%0d] pair 0 starved %0d cycles after its demand", cycle, starved_at - demand_at);
    mgr_lat_max = 4;

    wait_done();
    for (int p = 0; p < NumPairs; p++) void'(refs[p].compare_image(memory));
  endtask

  // quota: the borrower runs alone and borrows from the idle reservations, then the owners'
  // demand reclaims them; with +fence the borrower is fenced while it holds borrowed lines
  task automatic reclaim_test();
    int unsigned borrower, lines, lines_max, own_limit;
    longint unsigned start, demand_at, back_at, fence_at;
    longint unsigned served_at[NumPairs];
    logic [31:0] status;
    bit fence;
    fence = $test$plusargs("fence");
    if (NumPairs < 4) begin
      fail("the reclaim run needs four pairs");
      return;
    end
    borrower = 1;
    select_pairs("stream", NumPairs);
    program_of[borrower] = "stream_long";
    budget[borrower] = 16384;
    if (!$value$plusargs("line_limit=%d", line_limit_of[borrower])) line_limit_of[borrower] = 16;
    own_limit = ResvLines + line_limit_of[borrower];
    // a slow manager port lets committed lines pile up past the borrower's own lines
    mgr_lat_max = 1000;
    start_run();
    u_apb.write(pair_reg(borrower, OffBorrow), 32'h0001_0000 | 32'(ResvLines));

    // no watermark headroom, so the borrower runs into its own limits
    begin
      int unsigned headroom;
      if (!$value$plusargs("headroom=%d", headroom)) headroom = 0;
      u_apb.write(pair_reg(borrower, OffPairHeadroom), headroom);
    end

    // the owners stay disabled, so their reservations are idle
    for (int p = 0; p < NumPairs; p++)
      if (p != borrower) u_apb.write(pair_reg(p, OffCtrl), 32'(p) << 4);
    clear_marks();
    core_run[2*borrower] = 1;
    core_run[2*borrower+1] = 1;

    // borrowing: more lines than the reservation and the pool limit give
    start = cycle;
    lines_max = 0;
    do begin
      repeat (16) @(posedge clk);
      u_apb.read(pair_reg(borrower, OffStatus), status);
      lines = status[26:16];
      if (lines > lines_max) lines_max = lines;
    end while (lines <= own_limit + BorrowSeen && cycle - start < 40000);
    $display("[%0d] borrower holds %0d lines, its reservation and pool limit give %0d", cycle,
             lines, own_limit);
    if (lines <= own_limit + BorrowSeen) begin
      fail($sformatf("pair %0d never borrowed %0d lines: at most %0d lines against %0d of its own",
                     borrower, BorrowSeen, lines_max, own_limit));
      finish_test();
    end

    if (fence) begin
      // every checkpoint of the borrower now fails, the third replay fences it
      fault_kind[2*borrower] = FaultCkpt;
      fault_point[2*borrower] = ctrl_in[2*borrower].retired + 1;
      fault_bit[2*borrower] = 11;
      fault_every[2*borrower] = 1;
      lines_max = 0;
      start = cycle;
      do begin
        repeat (16) @(posedge clk);
        u_apb.read(pair_reg(borrower, OffStatus), status);
        if (!status[1] && status[26:16] > lines_max) lines_max = status[26:16];
      end while (!status[1] && cycle - start < 100000);
      fence_at = cycle;
      if (!status[1]) begin
        fail($sformatf("pair %0d not fenced", borrower));
        finish_test();
      end
      $display("[%0d] borrower fenced, it held up to %0d lines while failing", cycle, lines_max);
      if (lines_max <= own_limit)
        fail($sformatf("test setup: the borrower held at most %0d lines while failing, none borrowed",
                       lines_max));

      // its uncommitted lines are dropped and its committed lines drain
      do begin
        repeat (16) @(posedge clk);
        u_apb.read(pair_reg(borrower, OffStatus), status);
      end while (status[26:16] != 0 && cycle - fence_at < 20000);
      if (status[26:16] != 0)
        fail($sformatf("fenced borrower still holds %0d lines %0d cycles after the fence",
                       status[26:16], cycle - fence_at));
      else $display("fenced borrower held no line %0d cycles after the fence", cycle - fence_at);
      pair_on[borrower] = 0;
    end

    // the owners' demand
    mgr_lat_max = 4;
    for (int p = 0; p < NumPairs; p++)
      if (p != borrower) u_apb.write(pair_reg(p, OffCtrl), 32'h1 | (32'(p) << 4));
    demand_at = cycle;
    for (int p = 0; p < NumPairs; p++) begin
      served_at[p] = 0;
      if (p == borrower) continue;
      core_run[2*p]   = 1;
      core_run[2*p+1] = 1;
    end
    back_at = 0;
    while (cycle - demand_at < 40000 && (back_at == 0 || served_at[0] == 0 || served_at[2] == 0 ||
                                         served_at[3] == 0)) begin
      repeat (8) @(posedge clk);
      for (int p = 0; p < NumPairs; p++)
      if (p != borrower && served_at[p] == 0 && ctrl_in[2*p].retired > 0) begin
        u_apb.read(pair_reg(p, OffStatus), status);
        if (status[26:16] != 0) served_at[p] = cycle;
      end
      if (back_at == 0) begin
        u_apb.read(pair_reg(borrower, OffStatus), status);
        if (status[26:16] <= own_limit) back_at = cycle;
      end
    end
    if (back_at == 0)
      fail($sformatf("borrowed lines not returned %0d cycles after the owners' demand",
                     cycle - demand_at));
    else
      $display("borrowed lines returned %0d cycles after the owners' demand (no bound stated)",
               back_at - demand_at);
    for (int p = 0; p < NumPairs; p++) begin
      if (p == borrower) continue;
      if (served_at[p] == 0) fail($sformatf("owner pair %0d held no line after its demand", p));
      else $display("owner pair %0d held its first line %0d cycles after the demand", p,
                    served_at[p] - demand_at);
    end

    wait_done();
    pair_on[borrower] = 1;
    for (int p = 0; p < NumPairs; p++) begin
      if (fence && p == borrower) continue;
      void'(refs[p].compare_image(memory));
    end
    // a replay can close below the first flipped count and commit, so only a lower bound holds
    if (fence && restarts_seen[borrower] < MaxRetries)
      fail($sformatf("borrower restarted %0d times before its fence, at least %0d expected",
                     restarts_seen[borrower], MaxRetries));
  endtask

  // lines held by every pair, read one register after the other
  task automatic read_lines(output int unsigned lines[NumPairs]);
    logic [31:0] status;
    for (int p = 0; p < NumPairs; p++) begin
      u_apb.read(pair_reg(p, OffStatus), status);
      lines[p] = status[26:16];
    end
  endtask

  function automatic int unsigned lines_of_others(int unsigned lines[NumPairs], int unsigned pair);
    int unsigned others;
    others = 0;
    for (int p = 0; p < NumPairs; p++) if (p != pair) others += lines[p];
    return others;
  endfunction

  // main-core write requests and beats of each pair that wait at the core port, and the pair's
  // halts
  bit              watch_refusals;
  longint unsigned refused_first   [NumPairs];
  longint unsigned refused_run     [NumPairs];
  longint unsigned refused_longest [NumPairs];
  longint unsigned halt_cycles     [NumPairs][$];
  count_t          halt_counts     [NumPairs][$];
  bit              halt_before     [NumPairs];

  initial watch_refusals = 0;

  always @(posedge clk) begin
    if (rst_n && watch_refusals) begin
      for (int p = 0; p < NumPairs; p++) begin
        if ((core_req[2*p].aw_valid && !core_rsp[2*p].aw_ready) ||
            (core_req[2*p].w_valid && !core_rsp[2*p].w_ready)) begin
          if (refused_run[p] == 0 && refused_first[p] == 0) refused_first[p] = cycle;
          refused_run[p]++;
          if (refused_run[p] > refused_longest[p]) refused_longest[p] = refused_run[p];
        end else begin
          refused_run[p] = 0;
        end
        if (ctrl_out[2*p].halt && !halt_before[p]) begin
          halt_cycles[p].push_back(cycle);
          halt_counts[p].push_back(ctrl_in[2*p].retired);
        end
        halt_before[p] = ctrl_out[2*p].halt;
      end
    end
  end

  task automatic clear_refusals();
    for (int p = 0; p < NumPairs; p++) begin
      refused_first[p] = 0;
      refused_run[p] = 0;
      refused_longest[p] = 0;
    end
  endtask

  // halts of a pair that had no upset, with the RAS records of the pair
  task automatic report_halts(int unsigned pair);
    logic [31:0] status, time_lo;
    if (halt_cycles[pair].size() == 0) return;
    for (int k = 0; k < halt_cycles[pair].size(); k++)
      $display("pair %0d halt %0d at cycle %0d, main core count %0d", pair, k + 1,
               halt_cycles[pair][k], halt_counts[pair][k]);
    for (int source = 7 * pair; source < 7 * pair + 7; source++) begin
      u_apb.read(16'hC00 + ApbAddrW'(32 * source), status);
      if (!status[0]) continue;
      u_apb.read(16'hC00 + ApbAddrW'(32 * source + 16), time_lo);
      $display("RAS source %0d: status 0x%08h (kind %0d), time %0d", source, status, status[8:4],
               time_lo);
    end
    fail($sformatf("pair %0d halted %0d times with no upset injected", pair,
                   halt_cycles[pair].size()));
  endtask

  // quota: the borrower takes most of the buffer while the owners are disabled and the manager
  // takes no write; the owners are then enabled with the manager released, and an owner that
  // becomes starved must stop being starved, or the borrowed lines must come back, within the
  // bound of the Quota section; a run in which no owner is starved fails
  task automatic reclaim_bound_test();
    int unsigned borrower, borrow_limit, lines[NumPairs], latency_set, starved, fill_timeout, fill;
    longint unsigned start, released_at, bound, latency, timeout, longest, poll_at;
    longint unsigned starved_at[NumPairs], over_at[NumPairs];
    logic [31:0] value;
    if (NumPairs < 4) begin
      fail("the reclaim bound run needs four pairs");
      return;
    end
    borrower = 1;
    if (!$value$plusargs("latency=%d", latency_set)) latency_set = 1000;
    if (!$value$plusargs("borrow=%d", borrow_limit)) borrow_limit = (NumPairs - 1) * ResvLines;
    if (!$value$plusargs("fill_timeout=%d", fill_timeout)) fill_timeout = 65535;

    // the borrower takes pool lines up to its line limit and borrows the idle reservations on
    // top, so its borrowed lines are at most its lines past the pool limit
    select_pairs("stream", NumPairs);
    program_of[borrower] = "stream_long";
    budget[borrower] = 16384;
    line_limit_of[borrower] = NumLines - borrow_limit;
    merge_stores = 1;
    mgr_lat_max = latency_set;
    start_run();
    u_apb.write(pair_reg(borrower, OffBorrow), 32'h0001_0000 | 32'(borrow_limit));
    u_apb.write(pair_reg(borrower, OffPairHeadroom), 32'h0);
    for (int p = 0; p < NumPairs; p++)
      if (p != borrower) u_apb.write(pair_reg(p, OffCtrl), 32'(p) << 4);

    // writes wait far longer than the default stall timeout while the manager is held
    for (int p = 0; p < NumPairs; p++) u_apb.write(pair_reg(p, OffTimeout), fill_timeout);
    u_apb.read(pair_reg(borrower, OffTimeout), value);
    timeout = value[15:0];

    // the manager takes no write until the release, so no line drains; the assumptions of the
    // bound hold from the release on
    mgr_hold_writes = 1;
    clear_marks();
    clear_refusals();
    for (int p = 0; p < NumPairs; p++) begin
      halt_cycles[p].delete();
      halt_counts[p].delete();
    end
    watch_refusals = 1;
    core_run[2*borrower] = 1;
    core_run[2*borrower+1] = 1;

    // the borrower stops at a full set or at its limits
    start = cycle;
    do begin
      fill = lines[borrower];
      repeat (1024) @(posedge clk);
      read_lines(lines);
    end while (lines[borrower] != fill && cycle - start < 30000);
    $display("[%0d] borrower holds %0d of %0d lines, at most %0d of them borrowed", cycle,
             lines[borrower], NumLines,
             lines[borrower] > line_limit_of[borrower] ? lines[borrower] - line_limit_of[borrower] : 0);
    if (lines[borrower] <= line_limit_of[borrower]) begin
      fail($sformatf("test setup: the borrower holds %0d lines and borrowed none",
                     lines[borrower]));
      report_halts(borrower);
      finish_test();
    end

    // the owners' demand, with the manager taking every beat from here on, so the assumptions
    // of the bound hold; an owner is starved once it holds fewer than its reserved lines and
    // every line is held, and the poll before that bounds the cycle it began
    for (int p = 0; p < NumPairs; p++) begin
      starved_at[p] = 0;
      over_at[p] = 0;
      if (p == borrower) continue;
      u_apb.write(pair_reg(p, OffCtrl), 32'h1 | (32'(p) << 4));
      core_run[2*p]   = 1;
      core_run[2*p+1] = 1;
    end
    u_mem.b_latency_max = 0;
    mgr_hold_writes = 0;
    released_at = cycle;

    // over: no longer starved, or no borrowed line held; the borrower's lines past its pool
    // limit bound its borrowed lines, because a free pays the borrowed lines back first
    bound = 2 * timeout + 4 * borrow_limit + ((borrow_limit + 31) / 32 + 3) * mgr_lat_max + 512;
    poll_at = cycle;
    do begin
      longint unsigned last_poll;
      last_poll = poll_at;
      poll_at = cycle;
      read_lines(lines);
      for (int p = 0; p < NumPairs; p++) begin
        if (p == borrower) continue;
        if (starved_at[p] == 0 && lines[p] < ResvLines &&
            lines[p] + lines_of_others(lines, p) >= NumLines) begin
          starved_at[p] = last_poll;
          $display("[%0d] owner pair %0d starved, lines %0d/%0d/%0d/%0d", cycle, p, lines[0],
                   lines[1], lines[2], lines[3]);
        end else if (starved_at[p] != 0 && over_at[p] == 0 &&
                     (lines[p] >= ResvLines ||
                      NumLines - lines_of_others(lines, p) >= ResvLines ||
                      lines[borrower] <= line_limit_of[borrower])) begin
          over_at[p] = cycle;
        end
      end
      starved = 0;
      for (int p = 0; p < NumPairs; p++) if (starved_at[p] != 0 && over_at[p] == 0) starved++;
      repeat (4) @(posedge clk);
    end while ((starved > 0 || lines[borrower] > line_limit_of[borrower]) &&
               cycle - released_at < 3 * bound);
    $display("[%0d] lines %0d/%0d/%0d/%0d at the end of the watch", cycle, lines[0], lines[1],
             lines[2], lines[3]);

    latency = u_mem.b_latency_max > mgr_lat_max ? u_mem.b_latency_max : mgr_lat_max;
    bound = 2 * timeout + 4 * borrow_limit + ((borrow_limit + 31) / 32 + 3) * latency + 512;
    $display("bound %0d cycles: stall timeout %0d, borrow limits %0d, write response latency %0d (%0d set, %0d seen)",
             bound, timeout, borrow_limit, latency, mgr_lat_max, u_mem.b_latency_max);
    longest = 0;
    starved = 0;
    for (int p = 0; p < NumPairs; p++) begin
      if (p == borrower) continue;
      if (starved_at[p] == 0) begin
        $display("owner pair %0d never starved, its longest write wait %0d cycles", p,
                 refused_longest[p]);
        continue;
      end
      starved++;
      if (over_at[p] == 0) begin
        fail($sformatf("owner pair %0d still starved and borrowed lines held %0d cycles after its starvation began, bound %0d",
                       p, cycle - starved_at[p], bound));
        continue;
      end
      $display("owner pair %0d: starvation over or borrowed lines back %0d cycles after it began, bound %0d",
               p, over_at[p] - starved_at[p], bound);
      if (over_at[p] - starved_at[p] > longest) longest = over_at[p] - starved_at[p];
      if (over_at[p] - starved_at[p] > bound)
        fail($sformatf("owner pair %0d: the return took %0d cycles, the Quota section bounds it by %0d",
                       p, over_at[p] - starved_at[p], bound));
    end
    if (starved == 0)
      fail($sformatf("no owner starved while the borrower held borrowed lines (%0d cycles watched)",
                     cycle - released_at));
    $display("longest starvation %0d cycles, bound %0d", longest, bound);

    mgr_lat_max = 4;
    wait_done();
    watch_refusals = 0;
    report_halts(borrower);
    for (int p = 0; p < NumPairs; p++) if (p != borrower) report_halts(p);
    check_memory();
    read_counters();
  endtask
