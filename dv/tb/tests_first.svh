// detections before the first commit and in the first epoch of instructions

function automatic int unsigned first_pair_arg();
  int unsigned pair;
  if (!$value$plusargs("pair=%d", pair)) pair = 0;
  if (pair >= NumPairs) begin
    fail($sformatf("pair %0d is not in the build", pair));
    pair = 0;
  end
  return pair;
endfunction

function automatic longint signed first_store_index(int unsigned pair);
  for (int unsigned i = 0; i < traces[pair].n; i++)
    if (traces[pair].recs[i].kind == KindStore && !is_device(traces[pair].recs[i].addr))
      return longint'(i);
  return -1;
endfunction

// every other pair ran without a halt and left its own image
task automatic first_others_clean(int unsigned pair);
  for (int p = 0; p < NumPairs; p++) begin
    if (p == pair || !pair_on[p]) continue;
    if (refs[p].rollbacks != 0 || halts_seen[p] != 0)
      fail($sformatf("pair %0d halted %0d times for pair %0d's upset", p, halts_seen[p], pair));
  end
endtask

task automatic first_expect_empty(int unsigned source);
  logic [31:0] status;
  u_apb.read(rec_reg(source, OffErrStatus), status);
  if (status[0])
    fail($sformatf("record %0d holds kind %0d (%s), expected none", source, status[8:4],
                   kind_name(status[8:4])));
endtask

// the pair's first epoch of instructions opens within a few restarts, or the run ends here
task automatic first_wait_open(int unsigned pair);
  logic [31:0] status;
  longint unsigned start;
  start = cycle;
  status = '0;
  while (!refs[pair].first_open && !status[1] && cycle - start < 4000) begin
    repeat (16) @(posedge clk);
    u_apb.read(pair_reg(pair, OffStatus), status);
  end
  if (refs[pair].first_open) return;
  fail($sformatf(
       "pair %0d limit still 0 %0d cycles after its start, status 0x%08h (fenced %0b), %0d halts, %0d restarts",
       pair,
       cycle - start,
       status,
       status[1],
       halts_seen[pair],
       refs[pair].restarts
       ));
  dump_ports();
  dump_status();
  finish_test();
endtask

// a flip in the main core's reset checkpoint: the signatures differ before anything has
// committed, so the pair restarts with no restore words, sends its reset checkpoint again
// and then runs its program as if nothing happened
task automatic first_ckpt_upset_test();
  int unsigned pair;
  ras_rec_t rec;
  logic [31:0] status;
  pair = first_pair_arg();
  select_pairs("stream", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 512;
  fault_kind[2*pair] = FaultCkpt;
  fault_point[2*pair] = 0;
  fault_bit[2*pair] = 37;
  fault_armed[2*pair] = 1;
  start_run();
  clear_marks();
  start_cores();
  first_wait_open(pair);
  wait_done();
  check_memory();
  read_counters();
  $display("pair %0d: %0d halts, %0d restarts with no restore words, %0d in all, worst restart %0d cycles",
           pair, halts_seen[pair], refs[pair].first_restarts, refs[pair].restarts,
           refs[pair].restart_max);
  if (refs[pair].faults_injected != 1) fail("test setup: the reset checkpoint took no flip");
  if (halts_seen[pair] != 1 || refs[pair].restarts != 1 || refs[pair].first_restarts != 1)
    fail($sformatf(
         "pair %0d halted %0d times and restarted %0d times (%0d with no restore words), expected one restart with none",
         pair,
         halts_seen[pair],
         refs[pair].restarts,
         refs[pair].first_restarts
         ));
  read_record(pair * 7 + SrcMismatch, rec);
  expect_record(rec, pair * 7 + SrcMismatch, ErrMmSig, SevUncorrected);
  if (rec.addr != 0) fail($sformatf("signature mismatch record address 0x%0h, expected 0", rec.addr));
  first_expect_empty(pair * 7 + SrcFence);
  u_apb.read(pair_reg(pair, OffStatus), status);
  if (status[1] || status[2])
    fail($sformatf("pair %0d status 0x%08h at the end, expected neither fenced nor halted", pair,
                   status));
  first_others_clean(pair);
endtask

// a flip in the checker's first store: the mismatch comes in the first epoch of instructions,
// after the reset checkpoint has committed, so that checkpoint is restored with all its words
task automatic first_chk_write_upset_test();
  int unsigned pair;
  longint signed index;
  ras_rec_t rec;
  pair = first_pair_arg();
  select_pairs("stream", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 512;
  start_run();
  index = first_store_index(pair);
  if (index < 0) begin
    fail("program of the pair makes no store");
    return;
  end
  fault_kind[2*pair+1] = FaultData;
  fault_point[2*pair+1] = 0;
  fault_bit[2*pair+1] = 5;
  fault_armed[2*pair+1] = 1;
  clear_marks();
  start_cores();
  first_wait_open(pair);
  wait_done();
  check_memory();
  read_counters();
  $display("pair %0d: %0d halts, restored count %0d/%0d, %0d restarts with no restore words, worst restart %0d cycles",
           pair, halts_seen[pair], restored_at[2*pair], restored_at[2*pair+1],
           refs[pair].first_restarts, refs[pair].restart_max);
  if (refs[pair].faults_injected != 1) fail("test setup: the checker's store took no flip");
  if (halts_seen[pair] != 1 || refs[pair].restarts != 1 || refs[pair].first_restarts != 0)
    fail($sformatf(
         "pair %0d halted %0d times and restarted %0d times (%0d with no restore words), expected one restore",
         pair,
         halts_seen[pair],
         refs[pair].restarts,
         refs[pair].first_restarts
         ));
  if (restored_at[2*pair] != 0 || restored_at[2*pair+1] != 0)
    fail($sformatf("pair %0d restored counts %0d/%0d, expected the reset checkpoint at 0", pair,
                   restored_at[2*pair], restored_at[2*pair+1]));
  read_record(pair * 7 + SrcMismatch, rec);
  expect_record(rec, pair * 7 + SrcMismatch, ErrMmData, SevUncorrected);
  if (rec.addr != traces[pair].recs[index].addr)
    fail($sformatf("data mismatch record address 0x%0h, the first store is at 0x%0h", rec.addr,
                   traces[pair].recs[index].addr));
  first_expect_empty(pair * 7 + SrcFence);
  first_others_clean(pair);
endtask

// every reset checkpoint of the main core is flipped: the first run and its three replays fail,
// so the fourth detection before the first commit fences the pair with its record, and the
// other pairs run to their own images
task automatic first_fence_test();
  int unsigned pair;
  logic [31:0] status;
  longint unsigned start;
  ras_rec_t rec;
  pair = first_pair_arg();
  select_pairs("stream", NumPairs);
  if (NumPairs > 2) program_of[(pair+1)%NumPairs] = "sameline";
  for (int p = 0; p < NumPairs; p++) budget[p] = 512;
  fault_kind[2*pair] = FaultCkpt;
  fault_point[2*pair] = 0;
  fault_bit[2*pair] = 11;
  fault_every[2*pair] = 1;
  start_run();
  clear_marks();
  start_cores();
  start = cycle;
  status = '0;
  while (!status[1] && cycle - start < 20000) begin
    repeat (16) @(posedge clk);
    u_apb.read(pair_reg(pair, OffStatus), status);
  end
  if (!status[1]) begin
    fail($sformatf("pair %0d not fenced %0d cycles after its start, %0d halts, %0d restarts", pair,
                   cycle - start, halts_seen[pair], refs[pair].restarts));
    dump_ports();
    finish_test();
  end
  $display("[%0d] pair %0d fenced after %0d halts and %0d restarts with no restore words", cycle,
           pair, halts_seen[pair], refs[pair].first_restarts);
  if (halts_seen[pair] != MaxRetries + 1 || refs[pair].restarts != MaxRetries ||
      refs[pair].first_restarts != MaxRetries)
    fail($sformatf(
         "pair %0d halted %0d times and restarted %0d times (%0d with no restore words), expected %0d halts and %0d restarts with none",
         pair,
         halts_seen[pair],
         refs[pair].restarts,
         refs[pair].first_restarts,
         MaxRetries + 1,
         MaxRetries
         ));
  if (!status[2]) fail($sformatf("fenced pair %0d status 0x%08h, cores not halted", pair, status));
  check_fence_record(pair, release_cycle);
  read_record(pair * 7 + SrcFence, rec);
  if (rec.addr != 0)
    fail($sformatf("fence record names epoch %0d, the oldest uncommitted is 0", rec.addr));

  pair_on[pair] = 0;
  wait_done();
  for (int p = 0; p < NumPairs; p++) if (pair_on[p]) void'(refs[p].compare_image(memory));
  read_counters();
  pair_on[pair] = 1;
  if (refs[pair].drained_bytes != 0) fail($sformatf("fenced pair %0d drained bytes", pair));
  if (restarts_seen[pair] != MaxRetries)
    fail($sformatf("pair %0d restarted %0d times by the end, expected %0d", pair,
                   restarts_seen[pair], MaxRetries));
  if (!ctrl_out[2*pair].halt || !ctrl_out[2*pair+1].halt)
    fail($sformatf("fenced pair %0d does not keep its cores halted", pair));
  first_others_clean(pair);
endtask

// every reset checkpoint of the main core is flipped: a detection before the first commit is
// the failure of the first run, so the pair restarts after each of the first MaxRetries
// detections (its failed replays) and is fenced at the next one, with its record, as an epoch
// after the first commit would be; the other pairs run to their own images
task automatic first_fence_replays_test();
  int unsigned pair;
  logic [31:0] status;
  longint unsigned start;
  ras_rec_t rec;
  pair = first_pair_arg();
  select_pairs("stream", NumPairs);
  if (NumPairs > 2) program_of[(pair+1)%NumPairs] = "sameline";
  for (int p = 0; p < NumPairs; p++) budget[p] = 512;
  fault_kind[2*pair]  = FaultCkpt;
  fault_point[2*pair] = 0;
  fault_bit[2*pair]   = 23;
  fault_every[2*pair] = 1;
  start_run();
  clear_marks();
  start_cores();
  start  = cycle;
  status = '0;
  while (!status[1] && cycle - start < 20000) begin
    repeat (16) @(posedge clk);
    u_apb.read(pair_reg(pair, OffStatus), status);
  end
  if (!status[1]) begin
    fail($sformatf(
         "pair %0d not fenced %0d cycles after its start, %0d halts, %0d restarts",
         pair,
         cycle - start,
         halts_seen[pair],
         refs[pair].restarts
         ));
    dump_ports();
    finish_test();
  end
  $display("[%0d] pair %0d fenced after %0d detections and %0d restarts with no restore words",
           cycle, pair, halts_seen[pair], refs[pair].first_restarts);
  if (halts_seen[pair] != MaxRetries + 1 || refs[pair].restarts != MaxRetries ||
      refs[pair].first_restarts != MaxRetries)
    fail($sformatf(
         "pair %0d halted %0d times and restarted %0d times (%0d with no restore words), expected the fence at detection %0d after %0d failed replays, each restarted with none",
         pair,
         halts_seen[pair],
         refs[pair].restarts,
         refs[pair].first_restarts,
         MaxRetries + 1,
         MaxRetries
         ));
  if (!status[2]) fail($sformatf("fenced pair %0d status 0x%08h, cores not halted", pair, status));
  check_fence_record(pair, release_cycle);
  read_record(pair * 7 + SrcFence, rec);
  if (rec.addr != 0)
    fail($sformatf("fence record names epoch %0d, the oldest uncommitted is 0", rec.addr));

  pair_on[pair] = 0;
  wait_done();
  for (int p = 0; p < NumPairs; p++) if (pair_on[p]) void'(refs[p].compare_image(memory));
  read_counters();
  pair_on[pair] = 1;
  if (refs[pair].drained_bytes != 0) fail($sformatf("fenced pair %0d drained bytes", pair));
  if (restarts_seen[pair] != MaxRetries)
    fail($sformatf(
         "pair %0d restarted %0d times by the end, expected %0d",
         pair,
         restarts_seen[pair],
         MaxRetries
         ));
  if (!ctrl_out[2*pair].halt || !ctrl_out[2*pair+1].halt)
    fail($sformatf("fenced pair %0d does not keep its cores halted", pair));
  first_others_clean(pair);
endtask
