// cores with the write-through L1 data cache and fills in flight
task automatic use_l1();
  l1_on = 1;
  read_slots = 12;
  lookahead = 24;
endtask

// first cycle after reset: APB, a core read and the control port
task automatic test_first_cycle();
  logic [31:0] value;
  select_pairs("basic", NumPairs);
  load_programs();
  // with one pair the probe takes the main core, so that pair starts after configuration
  if (NumPairs > 1) begin
    core_run[0] = 1;
    core_run[1] = 1;
  end
  probe_first[NumCores-2] = 1;
  rst_n <= 1'b0;
  repeat (5) @(posedge clk);
  rst_n <= 1'b1;
  u_apb.read(RegId, value);
  if (value != IdValue) fail($sformatf("first-cycle ID read 0x%08h", value));
  repeat (20) @(posedge clk);
  if (probe_done[NumCores-2] != 2) fail("first-cycle read outside every region got no response");
  configure();
  start_cores();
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
  if (refs[p].markers < 20)
    fail($sformatf("pair %0d ended only %0d epochs", p, refs[p].markers));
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
  select_pairs("basic", NumPairs);
  stall_len = 1500;
  for (int p = 0; p < NumPairs; p++) begin
    stall_at[2*p+1].push_back(300);
    stall_at[2*p+1].push_back(1800);
    stall_at[2*p+1].push_back(4200);
  end
  run_programs();
  for (int p = 0; p < NumPairs; p++) begin
    if (skew_max[p] != SkewDepth)
      fail($sformatf(
           "pair %0d skew peaked at %0d write beats, expected %0d", p, skew_max[p], SkewDepth
           ));
    if (repl_max[p] != ReplDepth)
      fail($sformatf(
           "pair %0d replication peaked at %0d beats, expected %0d", p, repl_max[p], ReplDepth
           ));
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
  select_pairs("stream", NumPairs);
  if (NumPairs > 1) program_of[1] = "sameline";
  if (NumPairs > 2) program_of[2] = "basic";
  for (int p = 0; p < NumPairs; p++) budget[p] = 256;
  use_l1();
  load_programs();
  do_reset(5);
  @(posedge clk);
  configure();
  start_cores();
  inject_faults(points);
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
endtask

task automatic test_uc4_drain();
  if (NumPairs < 4) fail("use case 4 needs four pairs");
  select_pairs("stream_long", NumPairs);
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
