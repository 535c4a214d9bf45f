localparam int unsigned WreadyDetectLast = 6;
localparam int unsigned WreadyDetectHits = 2;
localparam int unsigned WreadyDetectShots = 160;
localparam int unsigned WreadyDetectMin = 16;
localparam int unsigned WreadyHaltTake = 4;
localparam int unsigned WreadyHaltAnswer = 68;
localparam int unsigned WreadyCheckerLag = 8;
localparam int unsigned WreadyBoundaryOffsets = 3;

// writes of every core as seen at its port
typedef struct {
  bit              open;
  longint unsigned arrival;
  bit              together;
  bit              first_taken;
  longint unsigned line;
  bit              atomic;
  bit              device;
  longint unsigned prev_line;
  bit              prev_store;
  longint unsigned prev_end;
} wready_write_t;

wready_write_t   wready_w             [NumCores];
longint unsigned wready_aw_total      [NumCores];
longint unsigned wready_b_total       [NumCores];

// SR-6 and SR-9 counts
longint unsigned wready_gather_atomics[NumCores];
longint unsigned wready_held_taken    [NumCores];
longint unsigned wready_held_together [NumCores];
longint unsigned wready_device_taken  [NumCores];

// halts that met a presented write, checked in the tests that set wready_halt_checks, because
// a fence clear drops what the halt still owed
bit              wready_halt_checks;
bit              wready_halted        [NumPairs];
longint unsigned wready_halt_at       [NumPairs];
bit              wready_halt_presented[NumCores];
bit              wready_halt_taken    [NumCores];
longint unsigned wready_halt_cases    [NumCores];
longint unsigned wready_halt_late     [NumCores];
longint unsigned wready_halt_bad_b    [NumCores];

// checker beats presented a line or more behind the main core
longint signed   wready_lag           [NumPairs];
longint unsigned wready_lag_beats     [NumPairs];
longint unsigned wready_lag_waits     [NumPairs];
longint unsigned wready_lag_first_wait[NumPairs];

// main-core beats accepted in each of the last cycles, bit 0 the present one, and the same
// seen from the last detection, bit 0 the cycle of the detection
longint unsigned wready_accept_hist   [NumPairs];
longint unsigned wready_detect_hist   [NumPairs];

// main-core beats arriving in the last cycles before the count reaches the limit
longint unsigned wready_boundary      [NumPairs] [WreadyBoundaryOffsets];
count_t          wready_retired_q     [NumCores];

function automatic void wready_clear();
  for (int c = 0; c < NumCores; c++) begin
    wready_w[c] = '{default: 0};
    wready_aw_total[c] = 0;
    wready_b_total[c] = 0;
    wready_gather_atomics[c] = 0;
    wready_held_taken[c] = 0;
    wready_held_together[c] = 0;
    wready_device_taken[c] = 0;
    wready_halt_presented[c] = 0;
    wready_halt_taken[c] = 0;
    wready_halt_cases[c] = 0;
    wready_halt_late[c] = 0;
    wready_halt_bad_b[c] = 0;
  end
  for (int p = 0; p < NumPairs; p++) begin
    wready_halted[p] = 0;
    wready_lag[p] = 0;
    wready_lag_beats[p] = 0;
    wready_lag_waits[p] = 0;
    wready_lag_first_wait[p] = 0;
    wready_accept_hist[p] = 0;
    wready_detect_hist[p] = 0;
    for (int k = 0; k < WreadyBoundaryOffsets; k++) wready_boundary[p][k] = 0;
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    wready_clear();
  end else begin
    for (int p = 0; p < NumPairs; p++) begin
      int m;
      bit halt_now;
      m = 2 * p;
      halt_now = ctrl_out[m].halt;

      wready_accept_hist[p] = (wready_accept_hist[p] << 1) |
          64'(core_req[m].w_valid && core_rsp[m].w_ready);

      // halt: a write presented and not yet taken must be taken and answered
      if (halt_now && !wready_halted[p]) begin
        wready_halt_at[p] = cycle;
        wready_detect_hist[p] = wready_accept_hist[p] >> 1;
        for (int c = m; c < m + 2; c++) begin
          wready_halt_presented[c] = core_req[c].aw_valid || core_req[c].w_valid;
          wready_halt_taken[c] = 0;
        end
      end
      if (halt_now)
        for (int c = m; c < m + 2; c++) begin
          if (core_rsp[c].b_valid && core_req[c].b_ready && core_rsp[c].b.resp != RespOkay)
            wready_halt_bad_b[c]++;
          if (wready_halt_presented[c] && !wready_halt_taken[c] && core_req[c].w_valid &&
              core_rsp[c].w_ready && core_req[c].w.last) begin
            wready_halt_taken[c] = 1;
            wready_halt_cases[c]++;
            if (cycle - wready_halt_at[p] > WreadyHaltTake) wready_halt_late[c]++;
          end
        end
      if (!halt_now && wready_halted[p] && wready_halt_checks) begin
        for (int c = m; c < m + 2; c++) begin
          if (wready_halt_presented[c] && !wready_halt_taken[c])
            fail($sformatf(
                 "core %0d write presented at the halt of cycle %0d never taken",
                 c,
                 wready_halt_at[p]
                 ));
          if (wready_aw_total[c] != wready_b_total[c])
            fail($sformatf(
                 "core %0d has %0d writes accepted and %0d B answers when its halt of cycle %0d ends",
                 c,
                 wready_aw_total[c],
                 wready_b_total[c],
                 wready_halt_at[p]
                 ));
          wready_halt_presented[c] = 0;
        end
      end
      if (halt_now && wready_halt_checks && cycle == wready_halt_at[p] + WreadyHaltAnswer)
        for (int c = m; c < m + 2; c++)
        if (wready_aw_total[c] + (core_req[c].aw_valid && core_rsp[c].aw_ready) !=
              wready_b_total[c] + (core_rsp[c].b_valid && core_req[c].b_ready))
          fail($sformatf(
               "core %0d writes not all answered %0d cycles after its halt", c, WreadyHaltAnswer));
      wready_halted[p] = halt_now;

      // checker acceptance while the main core's copy of its next write waits in the skew FIFO
      if (halt_now || ctrl_out[m].restart) begin
        wready_lag[p] = 0;
      end else begin
        if (core_req[m+1].w_valid && wready_lag[p] >= longint'(WreadyCheckerLag)) begin
          wready_lag_beats[p]++;
          if (!core_rsp[m+1].w_ready) begin
            if (wready_lag_waits[p] < 3)
              $display(
                  "[%0d] pair %0d checker beat to 0x%0h waits with the main core %0d beats ahead, checker count %0d limit %0d, main count %0d limit %0d",
                  cycle,
                  p,
                  core_req[m+1].aw.addr,
                  wready_lag[p],
                  ctrl_in[m+1].retired,
                  ctrl_out[m+1].limit,
                  ctrl_in[m].retired,
                  ctrl_out[m].limit
              );
            if (wready_lag_waits[p] == 0) wready_lag_first_wait[p] = cycle;
            wready_lag_waits[p]++;
          end
        end
        if (core_req[m].w_valid && core_rsp[m].w_ready) wready_lag[p]++;
        if (core_req[m+1].w_valid && core_rsp[m+1].w_ready) wready_lag[p]--;
      end

      // arrivals in the last cycles of an epoch and in the cycle after the count reached it
      if (!halt_now && !wready_w[m].open && core_req[m].w_valid && core_req[m].aw_valid &&
          wready_retired_q[m] + WreadyBoundaryOffsets > ctrl_out[m].limit &&
          wready_retired_q[m] <= ctrl_out[m].limit)
        wready_boundary[p][ctrl_out[m].limit-wready_retired_q[m]]++;
    end

    for (int c = 0; c < NumCores; c++) begin
      bit aw_hs, w_hs;
      aw_hs = core_req[c].aw_valid && core_rsp[c].aw_ready;
      w_hs  = core_req[c].w_valid && core_rsp[c].w_ready;

      if (!wready_w[c].open && (core_req[c].aw_valid || core_req[c].w_valid)) begin
        longint unsigned addr;
        addr = longint'(core_req[c].aw.addr);
        wready_w[c].open = 1;
        wready_w[c].arrival = cycle;
        wready_w[c].together = core_req[c].aw_valid && core_req[c].w_valid;
        wready_w[c].first_taken = 0;
        wready_w[c].line = addr >> LineOffW;
        wready_w[c].atomic = core_req[c].aw.user != '0 || core_req[c].aw.lock;
        wready_w[c].device = dev_regions && is_device(addr) && !wready_w[c].atomic;

        // SR-6: an atomic or exclusive to the line of the store retired in the cycle before
        if (wready_w[c].atomic && wready_w[c].together && wready_w[c].prev_store &&
            wready_w[c].prev_line == wready_w[c].line && wready_w[c].prev_end + 1 == cycle &&
            !ctrl_out[c].halt)
          wready_gather_atomics[c]++;
      end
      if (aw_hs) begin
        wready_aw_total[c]++;
      end
      if (w_hs && !wready_w[c].first_taken && wready_w[c].open) begin
        wready_w[c].first_taken = 1;
        if (!ctrl_out[c].halt && (wready_w[c].atomic || wready_w[c].device)) begin
          wready_held_taken[c]++;
          if (wready_w[c].together) wready_held_together[c]++;
          if (wready_w[c].device) wready_device_taken[c]++;
        end
      end
      if (w_hs && core_req[c].w.last) begin
        wready_w[c].open = 0;
        wready_w[c].prev_line = wready_w[c].line;
        wready_w[c].prev_store = !wready_w[c].atomic && !wready_w[c].device;
        wready_w[c].prev_end = cycle;
      end
      if (core_rsp[c].b_valid && core_req[c].b_ready) wready_b_total[c]++;
      wready_retired_q[c] = ctrl_in[c].retired;
    end
  end
end

function automatic void wready_expect_no_rollback();
  for (int p = 0; p < NumPairs; p++)
  if (pair_on[p] && refs[p].rollbacks != 0)
    fail($sformatf("pair %0d rolled back %0d times with no upset", p, refs[p].rollbacks));
endfunction

// SR-6: every atomic and store-conditional right behind a store to its line, with AW and W
// presented together; R, B and memory against the commit log
task automatic wready_gather_atomic_test();
  longint unsigned cases;
  select_pairs("gather_atomic", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 512;
  io_prepare();
  io_start();
  io_finish();
  wready_expect_no_rollback();
  for (int p = 0; p < NumPairs; p++) begin
    cases = wready_gather_atomics[2*p];
    $display("pair %0d: %0d atomics and exclusives presented right behind a store to their line",
             p, cases);
    if (cases < 200)
      fail($sformatf(
           "test setup: pair %0d presented %0d atomics behind a store to their line", p, cases));
  end
endtask

// SR-8: stores presented as the count reaches the limit, the next one in the cycle after,
// with several budgets and two instructions a beat on some runs
task automatic wready_limit_test();
  string prog;
  int unsigned base, lag, wanted;
  if (!$value$plusargs("prog=%s", prog)) prog = "stream";
  if (!$value$plusargs("budget=%d", base)) base = 37;

  // with +lag the store follows its predecessor's retirement by that many cycles, so the next
  // epoch's first store arrives in the cycle after the count reached the limit
  if (!$value$plusargs("lag=%d", lag)) lag = 0;
  aw_lag = lag;
  w_lag = lag;
  wanted = lag > 0 ? 0 : 1;
  merge_stores = $test$plusargs("merge");
  writes_at_limit = 1;
  select_pairs(prog, NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = base + 2 * p;
  run_programs();
  wready_expect_no_rollback();
  for (int p = 0; p < NumPairs; p++) begin
    $display(
        "pair %0d: budget %0d, %0d markers with a write presented, writes arriving with the count of the cycle before 0, 1 and 2 below the limit: %0d %0d %0d",
        p, budget[p], marker_write_waits[2*p], wready_boundary[p][0], wready_boundary[p][1],
        wready_boundary[p][2]);
    if (lag == 0 && marker_write_waits[2*p] == 0)
      fail($sformatf("test setup: pair %0d never sent a marker with a write presented", p));
    if (wready_boundary[p][wanted] == 0)
      fail(
          $sformatf(
          "test setup: pair %0d had no write arriving with the count %0d below its limit", p, wanted
          ));
  end
endtask

// SR-9: forced mismatches while the main core's store waits at the limit for its epoch's
// successor, so each halt meets a presented write that the halted pair must take and answer
task automatic wready_halt_drop_test();
  string prog;
  int unsigned shots, cases, wanted;
  if (!$value$plusargs("prog=%s", prog)) prog = "scatter_short";
  if (!$value$plusargs("cases_wanted=%d", wanted)) wanted = 12;
  writes_at_limit = 1;
  wready_halt_checks = 1;
  select_pairs(prog, NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 64;
  start_run();
  clear_marks();
  start_cores();
  shots = 0;
  cases = 0;
  while (cases < wanted && shots < 4 * wanted && !programs_done()) begin
    int unsigned halts_before;
    longint unsigned start;
    logic [31:0] commits_at, commits_now;

    // a store of pair 0 that has waited a cycle
    start = cycle;
    while (!(core_req[0].w_valid && !core_rsp[0].w_ready && wready_w[0].open &&
             cycle > wready_w[0].arrival + 1) && !programs_done() && cycle - start < 20000)
    @(posedge clk);
    if (programs_done() || cycle - start >= 20000) break;
    halts_before = halts_seen[0];
    u_apb.write(RegErrInject, 32'h1 | (32'(ErrTargetForced) << 4));
    start = cycle;
    while (halts_seen[0] == halts_before && cycle - start < 400) @(posedge clk);
    if (halts_seen[0] == halts_before) begin
      fail($sformatf("forced mismatch written at cycle %0d did not halt pair 0", start));
      break;
    end
    shots++;
    while (ctrl_out[0].halt && cycle - start < 4000) @(posedge clk);
    cases = wready_halt_cases[0];

    // two commits before the next shot, so no epoch fails three times
    u_apb.read(pair_reg(0, OffCommits), commits_at);
    do begin
      repeat (32) @(posedge clk);
      u_apb.read(pair_reg(0, OffCommits), commits_now);
    end while (commits_now - commits_at < 2 && !programs_done());
  end
  wait_done();
  check_memory();
  read_counters();
  $display("%0d forced mismatches of pair 0, %0d of them met a presented write", shots, cases);
  for (int c = 0; c < 2; c++) begin
    $display(
        "core %0d: %0d writes presented at a halt taken, %0d later than %0d cycles, %0d answers not OKAY",
        c, wready_halt_cases[c], wready_halt_late[c], WreadyHaltTake, wready_halt_bad_b[c]);
    if (wready_halt_late[c] != 0)
      fail($sformatf(
           "core %0d: %0d writes presented at a halt taken later than %0d cycles after it",
           c,
           wready_halt_late[c],
           WreadyHaltTake
           ));
    if (wready_halt_bad_b[c] != 0)
      fail($sformatf("core %0d: %0d answers during a halt were not OKAY", c, wready_halt_bad_b[c]));
  end
  if (refs[0].rollbacks != shots)
    fail($sformatf(
         "pair 0 rolled back %0d times for %0d forced mismatches", refs[0].rollbacks, shots));
  if (cases < wanted)
    fail($sformatf("test setup: %0d of %0d halts met a presented write", cases, wanted));
endtask

// SR-9: device writes and atomics presented with AW and W together take their first beat from
// the second register, a cycle or more after the AW
task automatic wready_held_first_test();
  string prog;
  if (!$value$plusargs("prog=%s", prog)) prog = "io_dev";
  select_pairs(prog, NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 512;
  io_prepare();
  io_start();
  io_finish();
  wready_expect_no_rollback();
  for (int p = 0; p < NumPairs; p++) begin
    int m;
    m = 2 * p;
    $display(
        "pair %0d: %0d device writes and atomics taken (%0d device writes), %0d presented with AW and W together",
        p, wready_held_taken[m], wready_device_taken[m], wready_held_together[m]);
    if (wready_held_together[m] == 0)
      fail($sformatf("test setup: pair %0d took no device write or atomic presented with its W", p
           ));
    if (prog == "io_dev" && wready_device_taken[m] == 0)
      fail($sformatf("test setup: pair %0d took no device write", p));
  end
endtask

// SR-9: a checker a line or more behind its main core stores at one beat per cycle
task automatic wready_checker_rate_test();
  string prog;
  if (!$value$plusargs("prog=%s", prog)) prog = "stream";
  select_pairs(prog, NumPairs);
  for (int p = 0; p < NumPairs; p++) begin
    budget[p] = 512;
    for (int k = 1; k <= 40; k++) stall_at[2*p+1].push_back(k * 211);
  end
  stall_len = 24;
  run_programs();
  wready_expect_no_rollback();
  for (int p = 0; p < NumPairs; p++) begin
    $display("pair %0d: %0d checker beats presented %0d or more beats behind, %0d of them waited",
             p, wready_lag_beats[p], WreadyCheckerLag, wready_lag_waits[p]);
    if (wready_lag_beats[p] < 200)
      fail($sformatf(
           "test setup: pair %0d checker presented %0d beats a line behind", p, wready_lag_beats[p]
           ));
    if (wready_lag_waits[p] != 0)
      fail($sformatf(
           "pair %0d checker waited %0d times with the main core %0d beats ahead, first at %0d",
           p,
           wready_lag_waits[p],
           WreadyCheckerLag,
           wready_lag_first_wait[p]
           ));
  end
endtask

// SR-10: a forced mismatch detected 0 to 6 cycles after a main-core beat is taken, exactly one
// rollback for each, and the replay commits
task automatic wready_detect_sweep_test();
  string prog, text;
  int unsigned covered[WreadyDetectLast+1];
  int unsigned shots, tries, missing;
  logic [31:0] rollbacks;
  if (!$value$plusargs("prog=%s", prog)) prog = "stream";
  merge_stores = $test$plusargs("merge");
  select_pairs("stream", NumPairs);
  program_of[0] = prog;
  budget[0] = 256;
  for (int d = 0; d <= WreadyDetectLast; d++) covered[d] = 0;
  wready_halt_checks = 1;
  start_run();
  clear_marks();
  start_cores();
  shots = 0;
  tries = 0;
  while (tries < WreadyDetectShots && !programs_done()) begin
    int unsigned halts_before, lead;
    longint unsigned shot_at, arrival, detect;
    logic [31:0] commits_at, commits_now;
    tries++;

    // a beat of pair 0 arrives, then a lead that steps through the offsets
    arrival = wready_w[0].arrival;
    while (wready_w[0].arrival == arrival && !programs_done()) @(posedge clk);
    if (programs_done()) break;
    lead = tries % (WreadyDetectLast + 4);
    repeat (lead) @(posedge clk);
    halts_before = halts_seen[0];
    shot_at = cycle;
    u_apb.write(RegErrInject, 32'h1 | (32'(ErrTargetForced) << 4));
    while (halts_seen[0] == halts_before && cycle - shot_at < 400) @(posedge clk);
    if (halts_seen[0] == halts_before) begin
      fail($sformatf("forced mismatch written at cycle %0d did not halt pair 0", shot_at));
      break;
    end
    shots++;
    detect = halt_rise[0] - 1;
    @(posedge clk);
    for (int d = 0; d <= WreadyDetectLast; d++) if (wready_detect_hist[0][d]) covered[d]++;
    while (ctrl_out[0].halt && cycle - shot_at < 4000) @(posedge clk);

    // the replay commits twice with no further halt
    u_apb.read(pair_reg(0, OffCommits), commits_at);
    do begin
      repeat (32) @(posedge clk);
      u_apb.read(pair_reg(0, OffCommits), commits_now);
    end while (commits_now - commits_at < 2 && !programs_done() &&
               halts_seen[0] == halts_before + 1);
    if (halts_seen[0] != halts_before + 1)
      fail($sformatf(
           "pair 0 halted %0d times after the forced mismatch of cycle %0d, detected at %0d with beats accepted 0..6 cycles before it: %b",
           halts_seen[0] - halts_before,
           shot_at,
           detect,
           wready_detect_hist[0][WreadyDetectLast:0]
           ));
    missing = 0;
    for (int d = 0; d <= WreadyDetectLast; d++) if (covered[d] < WreadyDetectHits) missing++;
    if (missing == 0 && shots >= WreadyDetectMin) break;
  end
  wait_done();
  check_memory();
  read_counters();
  u_apb.read(pair_reg(0, OffRollbacks), rollbacks);
  text = "";
  missing = 0;
  for (int d = 0; d <= WreadyDetectLast; d++) begin
    text = {text, $sformatf(" %0d", covered[d])};
    if (covered[d] < WreadyDetectHits) missing++;
  end
  $display("%0d forced mismatches, detections 0..%0d cycles after a beat's acceptance:%s", shots,
           WreadyDetectLast, text);
  if (rollbacks != shots)
    fail($sformatf("pair 0 PAIR_ROLLBACKS %0d for %0d forced mismatches", rollbacks, shots));
  for (int p = 1; p < NumPairs; p++)
    if (pair_on[p] && refs[p].rollbacks != 0)
      fail($sformatf("pair %0d rolled back %0d times with no upset", p, refs[p].rollbacks));
  if (missing != 0)
    fail($sformatf(
         "%0d offsets from a beat's acceptance had fewer than %0d detections:%s",
         missing,
         WreadyDetectHits,
         text
         ));
endtask
