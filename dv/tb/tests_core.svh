// cores with the write-through L1 data cache and fills in flight, looking as far ahead as K1
// allows
task automatic use_l1();
  l1_on = 1;
  read_slots = 12;
  lookahead = CloseMargin / 2;
endtask

// every port in the first cycle after the synchronized release of reset
task automatic check_held(string when);
  for (int c = 0; c < NumCores; c++)
    if (core_rsp[c].ar_ready || core_rsp[c].aw_ready || core_rsp[c].w_ready ||
      ctrl_out[c].ckpt_ready || core_rsp[c].r_valid || core_rsp[c].b_valid)
      fail($sformatf("core port %0d accepts or answers at the %s", c, when));
  if (apb_rsp.pready || mgr_req.r_ready || mgr_req.b_ready || mgr_req.ar_valid ||
      mgr_req.aw_valid || mgr_req.w_valid)
    fail($sformatf("APB or manager port active at the %s", when));
endtask

task automatic test_first_cycle();
  logic [31:0] value;
  select_pairs("basic", NumPairs);
  load_programs();

  // every core starts at the release: its reset checkpoint and a probe load go out at once.
  // Even pairs probe their own window and odd pairs the top of the address space, and no
  // region is enabled yet, so every probe is answered DECERR.
  for (int c = 0; c < NumCores; c++) begin
    probe_first[c] = 1;
    probe_addr[c] = ((c / 2) % 2 == 0) ? window_of(c / 2) + 64'h100 : 64'h80_0000_0000 - 64'h10;
    core_run[c] = 1;
  end
  rst_n <= 1'b0;
  repeat (5) @(posedge clk);
  rst_n <= 1'b1;

  // the release takes effect at the third edge after rst_n rises
  @(posedge clk);
  check_held("first edge after reset rises");
  @(posedge clk);
  check_held("second edge after reset rises");
  @(posedge clk);
  check_held("third edge after reset rises");
  irq <= '1;
  fork
    u_apb.read(RegId, value);
  join_none
  @(posedge clk);
  for (int c = 0; c < NumCores; c++) begin
    if (!core_req[c].ar_valid || !ctrl_in[c].ckpt_valid)
      fail($sformatf("core %0d presents no read or checkpoint word in the first cycle", c));
    if (c % 2 == 0 && !core_rsp[c].ar_ready)
      fail($sformatf("main core %0d read not accepted in the first cycle", c));
    if (!ctrl_out[c].ckpt_ready)
      fail($sformatf("core %0d checkpoint word not accepted in the first cycle", c));
  end
  if (!mgr_req.r_ready || !mgr_req.b_ready)
    fail($sformatf(
         "manager port R ready %0b B ready %0b in the first cycle", mgr_req.r_ready, mgr_req.b_ready
         ));
  wait fork;
  if (value != IdValue) fail($sformatf("first-cycle ID read 0x%08h", value));
  if (u_apb.last_wait != 1)
    fail($sformatf("first-cycle APB read took %0d wait states", u_apb.last_wait));

  // probes answered, then the programs run; an edge on an input that no route enables
  // is never delivered, which the empty handler logs confirm
  repeat (40) @(posedge clk);
  for (int c = 0; c < NumCores; c++)
    if (probe_done[c] != 2) fail($sformatf("core %0d first-cycle probe got no response", c));
  irq <= '0;
  configure();
  wait_done();
  check_memory();
endtask

// reset in mid-traffic, then the whole run again
task automatic test_reset_mid();
  select_pairs("stream", NumPairs);
  bp_pct = 20;
  load_programs();
  do_reset(5);
  @(posedge clk);
  configure();
  start_cores();
  repeat ($urandom_range(6000, 1500)) @(posedge clk);
  stop_cores();
  begin
    int unsigned length;
    length = $urandom_range(8, 1);
    $display("[%0d] reset asserted for %0d cycles", cycle, length);
    do_reset(length);
  end
  for (int p = 0; p < NumPairs; p++) if (pair_on[p]) refs[p].reset();
  reload_memory();
  @(posedge clk);
  configure();
  start_cores();
  wait_done();
  check_memory();
endtask

task automatic test_smoke();
  select_pairs("basic", 1);
  run_programs();
endtask

task automatic test_all_pairs();
  select_pairs("basic", NumPairs);
  if (NumPairs > 2) program_of[2] = "sameline";
  run_programs();
endtask

task automatic test_sameline();
  select_pairs("sameline", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 64;
  run_programs();
  for (int p = 0; p < NumPairs; p++)
    if (refs[p].markers < 20) fail($sformatf("pair %0d ended only %0d epochs", p, refs[p].markers));
endtask

task automatic test_forward();
  select_pairs("sameline", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 48;
  bp_pct = 60;
  mgr_lat_max = 40;
  run_programs();
endtask

task automatic test_conflict();
  select_pairs("conflict", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 8192;
  bp_pct = 30;
  run_programs();
  for (int p = 0; p < NumPairs; p++)
    if (refs[p].early_closes == 0)
      fail($sformatf("pair %0d: no epoch closed before its budget", p));
endtask

task automatic test_watermark();
  select_pairs("stream", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 16384;
  bp_pct = 50;
  mgr_lat_max = 20;
  run_programs();
  for (int p = 0; p < NumPairs; p++)
    if (refs[p].early_closes == 0)
      fail($sformatf("pair %0d: no epoch closed before its budget", p));
endtask

task automatic test_skew();
  select_pairs("loads", NumPairs);
  use_l1();
  stall_len = 1500;

  // The loads program stores every 23 instructions and meets the same set again after 32
  // stores. With four active pairs a pair holds one uncommitted line per set, so an epoch
  // longer than about 620 instructions can refuse the main core's store for the whole
  // stall, and replication would then never fill. Epochs are kept to 512 instructions.
  for (int p = 0; p < NumPairs; p++) budget[p] = 512;

  // one stall in the store phase for the write skew, two among the loads for replication
  for (int p = 0; p < NumPairs; p++) begin
    stall_at[2*p+1].push_back(300);
    stall_at[2*p+1].push_back(8000);
    stall_at[2*p+1].push_back(12000);
  end
  run_programs();
  for (int p = 0; p < NumPairs; p++) begin
    $display(
        "pair %0d: %0d cycles with a write waiting at full skew, %0d with reads waiting at full replication",
        p, skew_full_waits[p], repl_full_waits[p]);
    if (skew_max[p] != SkewDepth)
      fail($sformatf(
           "pair %0d skew peaked at %0d write beats, expected %0d", p, skew_max[p], SkewDepth));
    if (repl_max[p] != ReplDepth)
      fail($sformatf(
           "pair %0d replication peaked at %0d beats, expected %0d", p, repl_max[p], ReplDepth));
    if (skew_full_waits[p] == 0) fail($sformatf("pair %0d: no write waited at full skew", p));
    if (repl_full_waits[p] == 0) fail($sformatf("pair %0d: no read waited at full replication", p));
    if (refs[p].rollbacks != 0) fail($sformatf("pair %0d rolled back with no fault injected", p));
  end
endtask

task automatic test_backpressure();
  select_pairs("basic", NumPairs);
  if (NumPairs > 1) program_of[1] = "sameline";
  bp_pct = 50;
  ckpt_gap_pct = 50;
  mgr_lat_max = 30;
  run_programs();
endtask

task automatic test_uc1_upset();
  int unsigned points;
  if (!$value$plusargs("points=%d", points)) points = 40;

  // stream_half leaves room for 40 upsets one at a time
  select_pairs("stream_half", NumPairs);
  if (NumPairs > 1) program_of[1] = "sameline";
  if (NumPairs > 2) program_of[2] = "basic";
  for (int p = 0; p < NumPairs; p++) budget[p] = 256;
  use_l1();
  load_programs();
  do_reset(5);
  @(posedge clk);
  configure();
  start_cores();
  inject_faults(points, 1);
  wait_done();
  check_memory();
  read_counters();
endtask

task automatic test_uc2_contain();
  logic [31:0] status;
  if (NumPairs < 4) fail("use case 2 needs four pairs");
  select_pairs("stream_long", NumPairs);
  program_of[0] = "sameline";
  weight_of[1] = 4;
  weight_of[2] = 2;
  weight_of[3] = 1;
  line_limit_of[0] = 64;
  line_limit_of[1] = 256;
  line_limit_of[2] = 128;
  line_limit_of[3] = 64;
  merge_stores = 1;
  fault_kind[0] = FaultCkpt;
  fault_point[0] = 1;
  fault_bit[0] = 5;
  fault_every[0] = 1;
  load_programs();
  do_reset(5);
  @(posedge clk);
  configure();
  start_cores();
  check_fairness();
  pair_on[0] = 0;
  wait_done();
  pair_on[0] = 1;
  for (int p = 1; p < NumPairs; p++) void'(refs[p].compare_image(memory));
  u_apb.read(pair_reg(0, OffStatus), status);
  if (!status[1]) fail($sformatf("pair 0 not fenced, status 0x%08h", status));
  if (refs[0].restarts != MaxRetries || !refs[0].halted)
    fail($sformatf(
         "pair 0 restarted %0d times and is %s halted, expected %0d replays then a fence",
         refs[0].restarts,
         refs[0].halted ? "" : "not",
         MaxRetries
         ));
  if (refs[0].drained_bytes != 0) fail("fenced pair 0 drained bytes");
  check_fence_record(0, release_cycle);
endtask

task automatic test_uc4_drain();
  string prog;
  if (NumPairs < 4) fail("use case 4 needs four pairs");
  if (!$value$plusargs("prog=%s", prog)) prog = "stream_long";
  select_pairs(prog, NumPairs);
  merge_stores  = 1;
  measure_drain = 1;
  run_programs();
  measure_drain = 0;
  $display("drain issued W beats in %0d of %0d cycles with committed data waiting (%.1f%%)",
           busy_cycles, wait_cycles, 100.0 * real'(busy_cycles) / real'(wait_cycles));
  if (wait_cycles == 0) fail("committed data never waited");
  else if (busy_cycles * 10 < wait_cycles * 9) fail("drain below 90% of write beats");
endtask
// device accesses, every AMO and LR/SC against the commit log, one program per pair
task automatic test_io_mix();
  select_pairs("io_mix", NumPairs);
  dev_regions = 1;
  run_programs();
endtask

// forced mismatches while the main core has eight line fills outstanding; the
// fills are dropped, both L1s invalidated, and restart stays within its limit
task automatic test_rollback_many_reads();
  int unsigned shots;
  int unsigned tries;
  select_pairs("loads", NumPairs);
  use_l1();
  mgr_lat_max = 60;
  load_programs();
  do_reset(5);
  @(posedge clk);
  configure();
  start_cores();
  shots = 0;
  tries = 0;
  while (shots < 6 && tries < 400 && !programs_done()) begin
    int unsigned rollbacks_seen;
    tries++;
    while (fills_out[0] < 8 && !programs_done()) @(posedge clk);
    if (programs_done()) break;
    rollbacks_seen = refs[0].rollbacks;
    u_apb.write(RegErrInject, 32'h1 | (32'(ErrTargetForced) << 4));
    while (refs[0].rollbacks == rollbacks_seen && !programs_done()) @(posedge clk);
    if (refs[0].rollbacks != rollbacks_seen) shots++;
    while (refs[0].halted) @(posedge clk);

    // the next shot waits for two commits after the restart, so no epoch fails three times
    begin
      logic [31:0] commits_at, commits_now;
      u_apb.read(pair_reg(0, OffCommits), commits_at);
      do begin
        repeat (64) @(posedge clk);
        u_apb.read(pair_reg(0, OffCommits), commits_now);
      end while (commits_now - commits_at < 2 && !programs_done());
    end
  end
  wait_done();
  check_memory();
  read_counters();
  $display("%0d forced mismatches, most fills outstanding at a halt %0d", shots,
           fills_at_halt_max[0]);
  if (shots == 0) fail("no forced mismatch rolled pair 0 back");
  if (fills_at_halt_max[0] < 8)
    fail($sformatf("at most %0d fills outstanding at a halt, expected 8", fills_at_halt_max[0]));
endtask

// forced mismatches swept across the commit of the epoch whose checkpoints are
// being written: a detection before the commit restores the previous checkpoint,
// one in the commit cycle or later the new one, and the commit count agrees
task automatic commit_mismatch_sweep(bit by_total);
  int leads[$] = '{80, 78, 76, 72, 16, 14, 13, 12, 11, 10, 9, 8, 7, 6, 4, 2, 0, -4};
  int unsigned restored_new;
  int unsigned restored_old;

  // then shots at random points of the following epochs
  repeat (12) leads.push_back(-$urandom_range(300, 1));
  select_pairs("stream", NumPairs);
  if (!$value$plusargs("prog=%s", program_of[0])) program_of[0] = "stream_long";

  // counted from reset, the target drifts after the first rollback cuts a stream
  // short, and the shots land at other points of later epochs
  if (by_total) begin
    leads = '{16, 14, 12, 11, 10, 9, 8, 7, 6, 4};
    program_of[0] = "stream";
  end
  for (int p = 0; p < NumPairs; p++) budget[p] = 256;
  load_programs();
  do_reset(5);
  @(posedge clk);
  configure();
  start_cores();
  restored_new = 0;
  restored_old = 0;
  foreach (leads[i]) begin
    int unsigned j;
    longint unsigned epoch_end, epoch_prev;
    logic [31:0] commits_before, commits_after;
    if (programs_done()) break;

    // the next epoch end of both cores of pair 0, after the first commits
    j = (marker_at[0].size() > 2) ? marker_at[0].size() : 2;
    while ((marker_at[0].size() <= j || marker_at[1].size() <= j ||
            ckpt_words_at_marker[0].size() <= j || ckpt_words_at_marker[1].size() <= j) &&
           !programs_done())
    @(posedge clk);
    if (programs_done()) break;
    epoch_end  = marker_at[0][j];
    epoch_prev = marker_at[0][j-1];
    u_apb.read(pair_reg(0, OffCommits), commits_before);

    // fire with the checkpoint streams this many words short of their end
    if (by_total)
      while ((ckpt_words_seen[0] < CkptWords * (j + 1) - leads[i] ||
              ckpt_words_seen[1] < CkptWords * (j + 1) - leads[i]) && !programs_done())
      @(posedge clk);
    else
      while ((longint'(ckpt_words_seen[0]) + leads[i] <
              longint'(ckpt_words_at_marker[0][j] + CkptWords) ||
              longint'(ckpt_words_seen[1]) + leads[i] <
              longint'(ckpt_words_at_marker[1][j] + CkptWords)) && !programs_done())
      @(posedge clk);
    if (programs_done()) break;
    $display("[%0d] shot at lead %0d, checkpoint words %0d/%0d", cycle, leads[i],
             ckpt_words_seen[0], ckpt_words_seen[1]);
    u_apb.write(RegErrInject, 32'h1 | (32'(ErrTargetForced) << 4));
    begin
      longint unsigned shot_cycle;
      shot_cycle = cycle;
      while (!refs[0].halted && cycle - shot_cycle < 2000) @(posedge clk);
      if (!refs[0].halted) begin
        fail($sformatf("forced mismatch at lead %0d did not halt pair 0", leads[i]));
        break;
      end
      while (refs[0].halted && cycle - shot_cycle < 4000) @(posedge clk);
      if (refs[0].halted) begin
        fail($sformatf("pair 0 not restarted after the forced mismatch at lead %0d", leads[i]));
        break;
      end
    end
    u_apb.read(pair_reg(0, OffCommits), commits_after);
    $display("lead %0d: epoch %0d..%0d, restored %0d, commits %0d -> %0d", leads[i], epoch_prev,
             epoch_end, restored_at[0], commits_before, commits_after);
    if (restored_at[0] >= epoch_end) begin
      restored_new++;
      if (commits_after == commits_before)
        fail($sformatf(
             "pair 0 restored the checkpoint at %0d, whose epoch never committed", restored_at[0]));
    end else if (restored_at[0] == epoch_prev) begin
      restored_old++;
      if (commits_after != commits_before)
        fail($sformatf(
             "pair 0 committed the epoch ending at %0d but restored the one at %0d",
             epoch_end,
             epoch_prev
             ));
    end else begin
      fail($sformatf("pair 0 restored count %0d, before %0d", restored_at[0], epoch_prev));
    end

    dump_status();

    // two commits before the next shot, so no epoch fails three times
    do begin
      repeat (64) @(posedge clk);
      u_apb.read(pair_reg(0, OffCommits), commits_before);
    end while (commits_before - commits_after < 2 && !programs_done());
  end
  wait_done();
  check_memory();
  read_counters();
  $display("%0d shots restored the new checkpoint, %0d the previous one", restored_new,
           restored_old);
  if (restored_new + restored_old != leads.size())
    fail($sformatf("%0d of %0d shots taken before the programs ended", restored_new + restored_old,
                   leads.size()));
  if (!by_total && (restored_new == 0 || restored_old == 0))
    fail("the sweep did not straddle the commit of the epoch under the shot");
endtask

task automatic test_commit_mismatch();
  commit_mismatch_sweep(0);
endtask

task automatic test_commit_mismatch_drift();
  commit_mismatch_sweep(1);
endtask

// the checker of pair 0 hangs with reads outstanding: the compare timeout rolls
// the pair back, the missing halt_ack fences it after 64 cycles, and the other
// pairs run on to their final images
task automatic test_hang_fence();
  logic [31:0] status;
  longint unsigned halt_cycle_seen;
  longint unsigned fence_cycle_seen;
  select_pairs("basic", NumPairs);
  if (NumPairs > 2) program_of[2] = "sameline";
  hang_at[1] = 1500;
  load_programs();
  do_reset(5);
  @(posedge clk);
  configure();
  u_apb.write(pair_reg(0, OffTimeout), 32'd1024);
  start_cores();
  while (!hung[1]) @(posedge clk);
  while (!ctrl_out[0].halt) @(posedge clk);
  halt_cycle_seen  = cycle;
  fence_cycle_seen = 0;
  while (fence_cycle_seen == 0 && cycle - halt_cycle_seen < 200) begin
    longint unsigned asked;
    asked = cycle;
    u_apb.read(pair_reg(0, OffStatus), status);
    // the register port returns the status of the first access cycle, a cycle after the setup
    if (status[1]) fence_cycle_seen = asked + 1;
  end
  $display("pair 0 halted at %0d, fenced status first read at %0d", halt_cycle_seen,
           fence_cycle_seen);
  if (fence_cycle_seen == 0) fail("pair 0 not fenced 200 cycles after its halt");
  else if (fence_cycle_seen - halt_cycle_seen < HaltAckLimit ||
           fence_cycle_seen - halt_cycle_seen > HaltAckLimit + 8)
    fail($sformatf(
         "pair 0 fenced %0d cycles after its halt, expected %0d",
         fence_cycle_seen - halt_cycle_seen,
         HaltAckLimit
         ));
  pair_on[0] = 0;
  wait_done();
  pair_on[0] = 1;
  for (int p = 1; p < NumPairs; p++) void'(refs[p].compare_image(memory));
  for (int p = 1; p < NumPairs; p++) devices.check_done(p);
  if (refs[0].restarts != 0) fail("pair 0 restarted although a core never acknowledged halt");
  if (!ctrl_out[0].halt || !ctrl_out[1].halt) fail("fenced pair 0 does not keep its cores halted");
endtask

// protocol-model counterexamples at the top level; the Spike log decides every
// load value and final memory

// a read of a line right after a store to it, with the lookup kept busy by the
// other pairs, so the store waits; K1 is checked by a_one_request
task automatic test_model_read_after_store();
  select_pairs("stream", NumPairs);
  program_of[0] = "raw_load";
  run_programs();
  $display("core 0: %0d cycles with a store waiting for acceptance", store_waits[0]);
  if (store_waits[0] == 0) fail("no store of pair 0 waited for acceptance");
endtask

// a budget one above a multiple of the loop, so epoch ends walk through the
// loop and fall between a store and the read of its line
task automatic test_model_fwd_flush();
  select_pairs("raw_load", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 65;
  run_programs();
  for (int p = 0; p < NumPairs; p++) begin
    $display("core %0d: %0d reads of the last stored line within 4 cycles of a marker", 2 * p,
             marker_reads_after[2*p]);
    if (marker_reads_after[2*p] == 0)
      fail($sformatf("pair %0d never read its last stored line right after a marker", p));
  end
endtask

// pair 0 writes byte 1 of the lines pair 1 reads at the same set, and rolls
// back again and again; pair 1 stores byte 0 and reads both bytes at once
task automatic test_model_stale_bank();
  int unsigned shots;
  if (NumPairs < 2) begin
    fail("model_stale_bank needs two pairs");
    return;
  end
  select_pairs("stream", NumPairs);
  program_of[0] = "raw_store";
  program_of[1] = "raw_load";
  budget[0] = 48;
  budget[1] = 48;
  load_programs();
  do_reset(5);
  @(posedge clk);
  configure();
  start_cores();
  shots = 0;
  while (!programs_done() && ctrl_in[0].retired < traces[0].n - 200) begin
    logic [31:0] commits_at, commits_now;
    int unsigned rollbacks_seen;
    repeat ($urandom_range(120, 20)) @(posedge clk);
    rollbacks_seen = refs[0].rollbacks;
    u_apb.write(RegErrInject, 32'h1 | (32'(ErrTargetForced) << 4));
    while (refs[0].rollbacks == rollbacks_seen && !programs_done()) @(posedge clk);
    while (refs[0].halted) @(posedge clk);
    if (refs[0].rollbacks != rollbacks_seen) shots++;
    u_apb.read(pair_reg(0, OffCommits), commits_at);
    do begin
      repeat (32) @(posedge clk);
      u_apb.read(pair_reg(0, OffCommits), commits_now);
    end while (commits_now - commits_at < 2 && !programs_done());
  end
  wait_done();
  check_memory();
  read_counters();
  $display("%0d rollbacks of pair 0 while pair 1 read the same sets", shots);
  if (shots < 10) fail($sformatf("only %0d rollbacks of pair 0", shots));
endtask

// stores to a new line at every budget end, so a marker meets a presented
// write to a new line; the memory model flags a burst with no strobe set
task automatic test_model_marker_alloc();
  select_pairs("raw_store", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 61;
  writes_at_limit = 1;
  run_programs();
  for (int p = 0; p < NumPairs; p++) begin
    $display("core %0d: %0d markers while a write was presented", 2 * p, marker_write_waits[2*p]);
    if (marker_write_waits[2*p] == 0)
      fail($sformatf("pair %0d never sent a marker with a write presented", p));
  end
endtask
