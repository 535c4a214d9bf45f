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
    string prog;
    if (NumPairs < 4) begin
      fail("use case 2 needs four pairs");
      return;
    end
    if (!$value$plusargs("prog=%s", prog)) prog = "scatter";
    select_pairs(prog, NumPairs);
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
    if (!$value$plusargs("prog=%s", program_of[borrower])) program_of[borrower] = "stream_long";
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

  // store buffer sets as the ports show them: the owner, line and epoch of every held way, and
  // each pair's borrowed lines by the grants of the Quota section
  typedef struct {
    int unsigned     pair;
    longint unsigned line;
    longint unsigned epoch;
  } way_ref_t;

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     beat;
    bit              buffered;
  } write_ref_t;

  // a write that waits with every way of its set held while its pair holds fewer than its
  // reserved lines and some pair holds borrowed lines
  typedef struct {
    int unsigned     pair;
    int unsigned     set;
    longint unsigned start;
    longint unsigned stop;
    int unsigned     borrowed;
    bit              accepted;
  } starve_ref_t;

  bit              track_sets;
  way_ref_t        set_ref        [NumSets][$];
  int unsigned     held_ref       [NumPairs];
  int unsigned     borrowed_ref   [NumPairs];
  longint unsigned epoch_ref      [NumPairs];
  bit              active_ref     [NumPairs];
  int unsigned     borrow_cap_ref [NumPairs];
  write_ref_t      write_ref      [NumPairs][$];
  longint unsigned drain_line_ref [2**MgrIdW];
  bit              drain_buffered [2**MgrIdW];
  longint unsigned sets_changed_at;
  starve_ref_t     starve_log     [$];
  int              starve_open    [NumPairs];
  longint unsigned released_at;

  initial track_sets = 0;

  function automatic int unsigned set_of(longint unsigned line);
    return int'(line % NumSets);
  endfunction

  function automatic int unsigned lines_held_ref();
    int unsigned sum;
    sum = 0;
    for (int p = 0; p < NumPairs; p++) sum += held_ref[p];
    return sum;
  endfunction

  function automatic int unsigned borrowed_held_ref();
    int unsigned sum;
    sum = 0;
    for (int p = 0; p < NumPairs; p++) sum += borrowed_ref[p];
    return sum;
  endfunction

  // lines held with every active reservation counted in full
  function automatic int unsigned pool_held_ref();
    int unsigned sum;
    sum = 0;
    for (int p = 0; p < NumPairs; p++)
      sum += (active_ref[p] && held_ref[p] < ResvLines) ? ResvLines : held_ref[p];
    return sum;
  endfunction

  function automatic int unsigned line_limit_ref(int unsigned pair);
    return line_limit_of[pair] != 0 ? line_limit_of[pair] : NumLines / (2 * NumPairs);
  endfunction

  function automatic bit hit_ref(int unsigned pair, longint unsigned line);
    int unsigned s;
    s = set_of(line);
    for (int k = 0; k < set_ref[s].size(); k++)
      if (set_ref[s][k].pair == pair && set_ref[s][k].line == line &&
          set_ref[s][k].epoch == epoch_ref[pair])
        return 1;
    return 0;
  endfunction

  function automatic bit starving_ref(int unsigned pair);
    for (int k = 0; k < NumPairs; k++)
      if (starve_open[k] >= 0 && cycle - starve_log[starve_open[k]].start > 8) return 1;
    return 0;
  endfunction

  // reserved and pool grants first, so a line is borrowed only when neither holds
  function automatic void alloc_ref(int unsigned pair, longint unsigned line);
    way_ref_t way;
    int unsigned s, rise;
    bit reserved, pool;
    s = set_of(line);
    rise = (active_ref[pair] && held_ref[pair] < ResvLines) ? 0 : 1;
    reserved = held_ref[pair] < ResvLines && lines_held_ref() < NumLines;
    pool = held_ref[pair] < line_limit_ref(pair) && pool_held_ref() + rise <= NumLines;
    if (!reserved && !pool) begin
      if (borrowed_ref[pair] >= borrow_cap_ref[pair] || lines_held_ref() >= NumLines)
        fail($sformatf(
             "pair %0d took a line of set %0d with no grant: it holds %0d lines, %0d borrowed, %0d held in all",
             pair, s, held_ref[pair], borrowed_ref[pair], lines_held_ref()));
      else if (starving_ref(pair))
        fail($sformatf("pair %0d borrowed a line of set %0d while a pair was starved", pair, s));
      borrowed_ref[pair]++;
    end
    if (set_ref[s].size() >= NumWays)
      fail($sformatf("pair %0d took a line of set %0d, whose %0d ways are all held", pair, s,
                     NumWays));
    way.pair  = pair;
    way.line  = line;
    way.epoch = epoch_ref[pair];
    set_ref[s].push_back(way);
    held_ref[pair]++;
    sets_changed_at = cycle;
  endfunction

  // the B of a line frees the oldest copy of its address, and pays back a borrowed line first
  function automatic void free_ref(int unsigned pair, longint unsigned line);
    int unsigned s;
    int found;
    s = set_of(line);
    found = -1;
    for (int k = 0; k < set_ref[s].size(); k++)
      if (set_ref[s][k].pair == pair && set_ref[s][k].line == line &&
          (found < 0 || set_ref[s][k].epoch < set_ref[s][found].epoch))
        found = k;
    if (found < 0) begin
      fail($sformatf("B of pair %0d for line 0x%0h, which the model does not hold", pair,
                     line << LineOffW));
      return;
    end
    set_ref[s].delete(found);
    held_ref[pair]--;
    if (borrowed_ref[pair] > 0) borrowed_ref[pair]--;
    sets_changed_at = cycle;
  endfunction

  function automatic void reset_sets_ref();
    for (int s = 0; s < NumSets; s++) set_ref[s].delete();
    for (int p = 0; p < NumPairs; p++) begin
      held_ref[p] = 0;
      borrowed_ref[p] = 0;
      epoch_ref[p] = 0;
      active_ref[p] = pair_on[p];
      borrow_cap_ref[p] = 0;
      write_ref[p].delete();
      starve_open[p] = -1;
    end
    starve_log.delete();
    sets_changed_at = cycle;
    released_at = 0;
  endfunction

  // starvation as the port shows it before this edge's events
  function automatic void watch_starve(int unsigned pair);
    longint unsigned addr, line;
    bit buffered, accepted;
    int k;
    accepted = core_req[2*pair].w_valid && core_rsp[2*pair].w_ready;
    k = starve_open[pair];
    if (k >= 0) begin
      if (accepted || borrowed_held_ref() == 0 || ctrl_out[2*pair].halt) begin
        starve_log[k].stop = cycle;
        starve_log[k].accepted = accepted;
        starve_open[pair] = -1;
      end
      return;
    end
    if (!core_req[2*pair].w_valid || core_rsp[2*pair].w_ready || ctrl_out[2*pair].halt) return;
    if (write_ref[pair].size() != 0) begin
      addr = write_ref[pair][0].addr;
      buffered = write_ref[pair][0].buffered;
    end else if (core_req[2*pair].aw_valid) begin
      addr = longint'(core_req[2*pair].aw.addr);
      buffered = !core_req[2*pair].aw.lock && core_req[2*pair].aw.user == '0 && !is_device(addr);
    end else begin
      return;
    end
    line = addr >> LineOffW;
    if (buffered && held_ref[pair] < ResvLines && set_ref[set_of(line)].size() >= NumWays &&
        !hit_ref(pair, line) && borrowed_held_ref() != 0) begin
      starve_ref_t entry;
      entry.pair = pair;
      entry.set = set_of(line);
      entry.start = cycle;
      entry.stop = 0;
      entry.borrowed = borrowed_held_ref();
      entry.accepted = 0;
      starve_log.push_back(entry);
      starve_open[pair] = starve_log.size() - 1;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && track_sets) begin
      for (int p = 0; p < NumPairs; p++) watch_starve(p);

      // frees ahead of allocations, so a way freed and taken in one cycle is never a fifth
      if (mgr_rsp.b_valid && mgr_req.b_ready && drain_buffered[mgr_rsp.b.id])
        free_ref(int'(mgr_rsp.b.id >> MgrTrkW), drain_line_ref[mgr_rsp.b.id]);
      if (mgr_req.aw_valid && mgr_rsp.aw_ready) begin
        drain_line_ref[mgr_req.aw.id] = longint'(mgr_req.aw.addr) >> LineOffW;
        drain_buffered[mgr_req.aw.id] = !is_device(longint'(mgr_req.aw.addr));
      end

      for (int p = 0; p < NumPairs; p++) begin
        if (ctrl_out[2*p].halt) begin
          write_ref[p].delete();
          continue;
        end
        if (core_req[2*p].aw_valid && core_rsp[2*p].aw_ready) begin
          write_ref_t entry;
          entry.addr = longint'(core_req[2*p].aw.addr);
          entry.beats = int'(core_req[2*p].aw.len) + 1;
          entry.beat = 0;
          entry.buffered = !core_req[2*p].aw.lock && core_req[2*p].aw.user == '0 &&
              !is_device(entry.addr);
          write_ref[p].push_back(entry);
        end

        // a core burst stays inside one line
        if (core_req[2*p].w_valid && core_rsp[2*p].w_ready && write_ref[p].size() != 0) begin
          longint unsigned line;
          line = write_ref[p][0].addr >> LineOffW;
          if (write_ref[p][0].buffered && !hit_ref(p, line)) alloc_ref(p, line);
          write_ref[p][0].beat++;
          if (write_ref[p][0].beat == write_ref[p][0].beats) void'(write_ref[p].pop_front());
        end
        if (ctrl_in[2*p].marker) epoch_ref[p]++;
      end
    end
  end

  // PAIR_STATUS.lines against the model while no line is taken or freed
  task automatic check_lines_ref(string when);
    int unsigned lines[NumPairs];
    longint unsigned asked;
    for (int tries = 0; tries < 16; tries++) begin
      asked = cycle;
      read_lines(lines);
      if (sets_changed_at + 4 < asked) begin
        for (int p = 0; p < NumPairs; p++) begin
          $display("[%0d] %s: pair %0d holds %0d lines (model %0d, %0d borrowed)", cycle, when, p,
                   lines[p], held_ref[p], borrowed_ref[p]);
          if (lines[p] != held_ref[p])
            fail($sformatf("%s: pair %0d PAIR_STATUS.lines %0d, the model holds %0d", when, p,
                           lines[p], held_ref[p]));
        end
        return;
      end
      repeat (64) @(posedge clk);
    end
    fail($sformatf("%s: the line counts never stood still for a comparison", when));
  endtask

  function automatic longint unsigned first_store_line(int unsigned pair);
    for (int unsigned i = 0; i < traces[pair].n; i++)
      if (traces[pair].recs[i].kind == KindStore && !is_device(traces[pair].recs[i].addr))
        return traces[pair].recs[i].addr >> LineOffW;
    return 0;
  endfunction

  function automatic string set_owners(int unsigned s);
    string text;
    text = "";
    for (int k = 0; k < set_ref[s].size(); k++)
      text = {text, $sformatf(" %0d:0x%0h", set_ref[s][k].pair, set_ref[s][k].line << LineOffW)};
    return text;
  endfunction

  // the borrowers take lines while the manager takes no write, until no line is taken or freed
  // for a while
  task automatic fill_sets(longint unsigned limit);
    longint unsigned start;
    start = cycle;
    do repeat (256) @(posedge clk); while (cycle - sets_changed_at < 2048 && cycle - start < limit);
    $display("[%0d] fill: %0d lines held, %0d borrowed", cycle, lines_held_ref(),
             borrowed_held_ref());
    for (int p = 0; p < NumPairs; p++)
      if (core_req[2*p].w_valid && write_ref[p].size() != 0)
        $display("pair %0d waits with a write of 0x%0h to set %0d, held by%s", p,
                 write_ref[p][0].addr, set_of(write_ref[p][0].addr >> LineOffW),
                 set_owners(set_of(write_ref[p][0].addr >> LineOffW)));
    check_lines_ref("after the fill");
  endtask

  // the first store line of every owner must meet a full set, else the run cannot starve
  function automatic void check_owner_sets(int unsigned borrower_mask);
    for (int p = 0; p < NumPairs; p++) begin
      int unsigned s;
      if (borrower_mask[p]) continue;
      s = set_of(first_store_line(p));
      $display("owner pair %0d stores first to set %0d, held by%s", p, s, set_owners(s));
      if (set_ref[s].size() < NumWays)
        fail($sformatf("test setup: set %0d of owner pair %0d holds %0d ways, not full", s, p,
                       set_ref[s].size()));
    end
  endfunction

  // the manager takes every beat from here on, with a fixed write response latency, so the
  // assumptions of the Quota section hold
  task automatic release_writes(int unsigned latency);
    mgr_lat_max = 4;
    mgr_b_lat_min = latency;
    u_mem.b_latency_max = 0;
    mgr_hold_writes = 0;
    released_at = cycle;
    $display("[%0d] manager released, write response latency %0d, %0d borrowed lines held",
             cycle, latency, borrowed_held_ref());
  endtask

  // every starvation must end, or every borrowed line come back, within
  // t + 2 T_S + 4 B + (ceil(B / 32) + 3) L_B + 512
  task automatic check_return(int unsigned latency);
    longint unsigned timeout, bound, latency_seen, longest, ended_by_accept;
    int unsigned borrow_sum;
    logic [31:0] value;
    timeout = 0;
    borrow_sum = 0;
    for (int p = 0; p < NumPairs; p++) begin
      if (borrow_cap_ref[p] == 0) continue;
      borrow_sum += borrow_cap_ref[p];
      u_apb.read(pair_reg(p, OffTimeout), value);
      if (value[15:0] > timeout) timeout = value[15:0];
    end
    bound = 2 * timeout + 4 * borrow_sum + ((borrow_sum + 31) / 32 + 3) * latency + 512;

    // the watch ends once no borrowed line is held and no starvation is open
    while (cycle - released_at < 3 * bound) begin
      bit open;
      open = 0;
      for (int p = 0; p < NumPairs; p++) if (starve_open[p] >= 0) open = 1;
      if (!open && borrowed_held_ref() == 0) break;
      repeat (16) @(posedge clk);
    end

    latency_seen = u_mem.b_latency_max > latency ? u_mem.b_latency_max : latency;
    bound = 2 * timeout + 4 * borrow_sum + ((borrow_sum + 31) / 32 + 3) * latency_seen + 512;
    $display("bound %0d cycles: stall timeout %0d, borrow limits %0d, write response latency %0d (%0d set, %0d seen)",
             bound, timeout, borrow_sum, latency_seen, latency, u_mem.b_latency_max);
    longest = 0;
    ended_by_accept = 0;
    foreach (starve_log[k]) begin
      longint unsigned stop, span;
      stop = starve_log[k].stop != 0 ? starve_log[k].stop : cycle;
      span = stop - starve_log[k].start;
      if (k < 8 || span > bound)
        $display("pair %0d starved at set %0d from %0d for %0d cycles with %0d borrowed lines held, %s",
                 starve_log[k].pair, starve_log[k].set, starve_log[k].start, span,
                 starve_log[k].borrowed, starve_log[k].stop == 0 ? "still starved" :
                 starve_log[k].accepted ? "ended by its write accepted" :
                 "ended with no borrowed line held");
      if (starve_log[k].start < released_at)
        fail($sformatf("test setup: pair %0d starved at %0d, before the manager was released",
                       starve_log[k].pair, starve_log[k].start));
      if (starve_log[k].stop == 0)
        fail($sformatf("pair %0d still starved %0d cycles after it began, with %0d borrowed lines held, bound %0d",
                       starve_log[k].pair, span, borrowed_held_ref(), bound));
      else if (span > bound)
        fail($sformatf("pair %0d starved for %0d cycles, the Quota section bounds it by %0d",
                       starve_log[k].pair, span, bound));
      if (span > longest) longest = span;
      if (starve_log[k].accepted) ended_by_accept++;
    end
    $display("%0d starvations, %0d ended by the write accepted, longest %0d cycles, bound %0d",
             starve_log.size(), ended_by_accept, longest, bound);
    if (starve_log.size() == 0)
      fail("no pair was starved: no write waited on a full set below its reservation while borrowed lines were held");
  endtask

  task automatic end_quota_run();
    mgr_lat_max = 4;
    mgr_b_lat_min = 1;
    wait_done();
    watch_refusals = 0;
    for (int p = 0; p < NumPairs; p++) report_halts(p);
    if (lines_held_ref() != 0)
      fail($sformatf("the model still holds %0d lines after the drain", lines_held_ref()));
    track_sets = 0;
    check_memory();
    read_counters();
  endtask

  task automatic quota_run_start();
    int unsigned timeout;
    if ($value$plusargs("timeout=%d", timeout))
      for (int p = 0; p < NumPairs; p++) u_apb.write(pair_reg(p, OffTimeout), timeout);
    clear_marks();
    clear_refusals();
    for (int p = 0; p < NumPairs; p++) begin
      halt_cycles[p].delete();
      halt_counts[p].delete();
    end
    watch_refusals = 1;
    mgr_hold_writes = 1;
    track_sets = 1;
  endtask

  // the owners commit their reset checkpoints before the release, so their first stores come
  // after it
  task automatic release_at_demand(int unsigned borrower_mask, int unsigned latency);
    bit ready;
    longint unsigned start;
    start = cycle;
    ready = 0;
    while (!ready && cycle - start < 20000) begin
      @(posedge clk);
      for (int p = 0; p < NumPairs; p++)
        if (!borrower_mask[p] && ctrl_out[2*p].limit != 0) ready = 1;
    end
    if (!ready) fail("no owner committed its reset checkpoint");
    release_writes(latency);
  endtask

  // quota: the borrowers fill the sets with the manager holding every write, the last lines
  // borrowed from the reservation of pair 0, which is enabled but idle; pair 0 then stores into
  // a full set and is starved
  task automatic starve_test();
    int unsigned latency, borrow_limit, mask, borrowers, rounds, rest;
    if (NumPairs < 2) begin
      fail("the starve run needs a borrower beside the owner");
      return;
    end
    if (!$value$plusargs("latency=%d", latency)) latency = 1000;
    if (!$value$plusargs("borrow=%d", borrow_limit)) borrow_limit = 64;
    select_pairs("stream", NumPairs);

    // The borrowers stream through the sets in step, and a set-full refusal of any of them
    // holds off every borrow grant in the next cycle. Their line limits therefore split the
    // pool so that it runs out with the first set of the streams full and no borrower's next
    // line in a full set: the first borrower walks the sets whole a few times and every
    // borrower then stops part way through the next round.
    borrowers = NumPairs - 1;
    rounds = NumWays > borrowers ? NumWays - borrowers : 0;
    rest = NumLines - ResvLines - rounds * NumSets;
    if (rounds == 0 || rest / borrowers == 0 || rest / borrowers >= NumSets) begin
      fail($sformatf("test setup: %0d borrowers cannot split the pool over %0d ways", borrowers,
                     NumWays));
      return;
    end
    mask = 0;
    for (int p = 1; p < NumPairs; p++) begin
      if (!$value$plusargs("prog=%s", program_of[p])) program_of[p] = "stream_long";
      budget[p] = 16384;
      line_limit_of[p] = rest / borrowers;
      mask |= 1 << p;
    end
    line_limit_of[1] += rounds * NumSets + rest % borrowers;
    merge_stores = 1;
    start_run();
    reset_sets_ref();
    for (int p = 1; p < NumPairs; p++) begin
      u_apb.write(pair_reg(p, OffBorrow), 32'h0001_0000 | 32'(borrow_limit));
      u_apb.write(pair_reg(p, OffPairHeadroom), 0);
      borrow_cap_ref[p] = borrow_limit;
    end
    quota_run_start();
    for (int p = 1; p < NumPairs; p++) begin
      core_run[2*p]   = 1;
      core_run[2*p+1] = 1;
    end
    fill_sets(60000);
    check_owner_sets(mask);

    core_run[0] = 1;
    core_run[1] = 1;
    release_at_demand(mask, latency);
    check_return(latency);
    end_quota_run();
  endtask

  // quota: one borrower fills the sets while the owners are disabled, borrowing their idle
  // reservations past its pool limit; the owners are then enabled and store into full sets
  task automatic reclaim_bound_test();
    int unsigned borrower, latency, borrow_limit;
    if (NumPairs < 2) begin
      fail("the reclaim bound run needs an owner beside the borrower");
      return;
    end
    borrower = 1;
    if (!$value$plusargs("latency=%d", latency)) latency = 1000;
    if (!$value$plusargs("borrow=%d", borrow_limit)) borrow_limit = (NumPairs - 1) * ResvLines;
    select_pairs("stream", NumPairs);
    if (!$value$plusargs("prog=%s", program_of[borrower])) program_of[borrower] = "stream_long";
    budget[borrower] = 16384;
    line_limit_of[borrower] = NumLines - borrow_limit;
    merge_stores = 1;
    start_run();
    reset_sets_ref();
    u_apb.write(pair_reg(borrower, OffBorrow), 32'h0001_0000 | 32'(borrow_limit));
    u_apb.write(pair_reg(borrower, OffPairHeadroom), 0);
    borrow_cap_ref[borrower] = borrow_limit;
    for (int p = 0; p < NumPairs; p++)
      if (p != borrower) begin
        u_apb.write(pair_reg(p, OffCtrl), 32'(p) << 4);
        active_ref[p] = 0;
      end
    quota_run_start();
    core_run[2*borrower]   = 1;
    core_run[2*borrower+1] = 1;
    fill_sets(60000);
    check_owner_sets(1 << borrower);

    for (int p = 0; p < NumPairs; p++) begin
      if (p == borrower) continue;
      u_apb.write(pair_reg(p, OffCtrl), 32'h1 | (32'(p) << 4));
      active_ref[p] = 1;
      core_run[2*p]   = 1;
      core_run[2*p+1] = 1;
    end
    release_at_demand(1 << borrower, latency);
    check_return(latency);
    end_quota_run();
  endtask

  // the checker of one pair: the last cycle it took or gave a beat, response or checkpoint word,
  // and the cycles since then in which no main-core write beat waited for it
  bit              watch_checker;
  int unsigned     checker_pair;
  longint unsigned checker_last;
  longint unsigned checker_free;
  bit              checker_frozen;

  localparam longint unsigned CheckerStopAt = 400;
  localparam int unsigned WaitSeen = 64;

  initial watch_checker = 0;

  always @(posedge clk) begin
    if (rst_n && watch_checker && !checker_frozen) begin
      int unsigned m, c;
      m = 2 * checker_pair;
      c = m + 1;
      if (ctrl_out[m].halt) begin
        checker_frozen = 1;
      end else if (core_port_transfer(c) || (core_req[c].aw_valid && core_rsp[c].aw_ready) ||
                   (ctrl_in[c].ckpt_valid && ctrl_out[c].ckpt_ready)) begin
        checker_last = cycle;
        checker_free = 0;
      end else if (skew_now[checker_pair] == 0) begin
        checker_free++;
      end
    end
  end

  // the manager holds AW and W ready low for four stall timeouts while every pair stores: a
  // write that waits for a line is no compare stall, so no pair times out; with stop_checker
  // the checker of the last pair stops presenting and that pair still times out
  task automatic mgr_hold_run(bit stop_checker);
    logic [31:0] value;
    longint unsigned timeout, start, waiting_at, detected;
    int unsigned victim;
    bit waiting;
    ras_rec_t rec;
    victim = NumPairs - 1;
    select_pairs("stream", NumPairs);
    start_run();
    u_apb.read(pair_reg(victim, OffTimeout), value);
    timeout = value[15:0];
    if (stop_checker) begin
      stall_len = timeout + timeout / 2;
      stall_at[2*victim+1].push_back(CheckerStopAt);
      checker_pair = victim;
      checker_last = 0;
      checker_free = 0;
      checker_frozen = 0;
      watch_checker = 1;
    end
    clear_marks();
    clear_refusals();
    for (int p = 0; p < NumPairs; p++) begin
      halt_cycles[p].delete();
      halt_counts[p].delete();
    end
    watch_refusals = 1;
    mgr_hold_writes = 1;
    start_cores();

    // every main core waits with a write once its lines are used up
    start = cycle;
    do begin
      @(posedge clk);
      waiting = 1;
      for (int p = 0; p < NumPairs; p++) if (refused_run[p] < WaitSeen) waiting = 0;
    end while (!waiting && cycle - start < 30000);
    waiting_at = cycle;
    if (!waiting) fail("test setup: the main cores never all waited with the manager held");
    $display("[%0d] every main core waits, the manager holds writes for %0d more cycles", cycle,
             4 * timeout);
    repeat (4 * timeout) @(posedge clk);
    mgr_hold_writes = 0;
    for (int p = 0; p < NumPairs; p++) begin
      $display("pair %0d: longest write wait %0d cycles, PAIR_TIMEOUT %0d", p,
               refused_longest[p], timeout);
      if (!(stop_checker && p == victim) && halt_cycles[p].size() == 0 &&
          refused_longest[p] <= 2 * timeout)
        fail($sformatf("test setup: pair %0d waited at most %0d cycles with the manager held",
                       p, refused_longest[p]));
    end

    wait_done();
    watch_refusals = 0;
    watch_checker = 0;
    check_memory();
    read_counters();
    for (int p = 0; p < NumPairs; p++) begin
      bit expected;
      expected = stop_checker && p == victim;
      u_apb.read(pair_reg(p, OffStatus), value);
      if (value[1]) fail($sformatf("pair %0d fenced", p));
      u_apb.read(rec_reg(7 * p + SrcFence, OffErrStatus), value);
      if (value[0]) fail($sformatf("pair %0d has a fence record, status 0x%08h", p, value));
      read_record(7 * p + SrcTimeout, rec);
      if (!expected) begin
        if (rec.status[0])
          fail($sformatf("pair %0d timed out with its writes waiting for lines", p));
        report_halts(p);
        continue;
      end

      // the timeout comes PAIR_TIMEOUT stall cycles after the checker's last compare
      expect_record(rec, 7 * p + SrcTimeout, ErrTimeout, SevUncorrected);
      detected = stamp_cycle(rec.stamp);
      $display("pair %0d: checker's last event at %0d, timeout at %0d (%0d cycles, %0d of them with no write beat waiting for it), first halt at %0d",
               p, checker_last, detected, detected - checker_last, checker_free,
               halt_cycles[p].size() != 0 ? halt_cycles[p][0] : 0);
      if (checker_last == 0 || detected < checker_last + timeout - 2 ||
          detected > checker_last + timeout + checker_free + 8)
        fail($sformatf("pair %0d timed out %0d cycles after its checker stopped, expected %0d stall cycles (%0d cycles with no write beat waiting for it)",
                       p, detected - checker_last, timeout, checker_free));
      if (halt_cycles[p].size() != 1)
        fail($sformatf("pair %0d halted %0d times, expected one rollback", p,
                       halt_cycles[p].size()));
    end
  endtask

  task automatic mgr_hold_test();
    mgr_hold_run(0);
  endtask

  task automatic mgr_hold_timeout_test();
    mgr_hold_run(1);
  endtask

// every pair streams line fills while the manager port holds its read data now and then:
// each pair's reads outstanding rise to its credits (8 by default), writes rise to the port's 32,
// and the memory model fails any read or write past 32
task automatic mgr_outstanding_test();
  select_pairs("loads", NumPairs);
  use_l1();
  mgr_lat_max = 100;
  load_programs();
  do_reset(5);
  @(posedge clk);
  configure();
  start_cores();
  fork
    while (!programs_done()) begin
      repeat (2000) @(posedge clk);
      mgr_hold_r = 1'b1;
      repeat (500) @(posedge clk);
      mgr_hold_r = 1'b0;
    end
  join_none
  wait_done();
  check_memory();
  read_counters();
  $display("most manager reads outstanding %0d", u_mem.reads_out_max);
  if (u_mem.writes_out_max != MgrWrites)
    fail($sformatf("at most %0d manager writes outstanding, expected %0d", u_mem.writes_out_max,
                   MgrWrites));
  for (int p = 0; p < NumPairs; p++) begin
    $display("pair %0d: most manager reads outstanding %0d", p, u_mem.pair_reads_out_max[p]);
    if (u_mem.pair_reads_out_max[p] != 8)
      fail($sformatf("pair %0d had at most %0d manager reads outstanding, its credits are 8", p,
                     u_mem.pair_reads_out_max[p]));
  end
endtask
