// directed runs for cover points that the other tests leave unhit

function automatic longint signed cover_store_index(int unsigned pair, int unsigned nth);
  int unsigned seen;
  seen = 0;
  for (int unsigned i = 0; i < traces[pair].n; i++) begin
    if (traces[pair].recs[i].kind != KindStore || is_device(traces[pair].recs[i].addr)) continue;
    if (seen == nth) return longint'(i);
    seen++;
  end
  return -1;
endfunction

task automatic cover_wait_lines_empty(int unsigned pair, int unsigned limit);
  logic [31:0] status;
  longint unsigned start;
  start = cycle;
  do begin
    repeat (64) @(posedge clk);
    u_apb.read(pair_reg(pair, OffStatus), status);
  end while (status[26:16] != 0 && cycle - start < limit);
  if (status[26:16] != 0)
    fail($sformatf("pair %0d still holds %0d lines %0d cycles later", pair, status[26:16], limit));
endtask

task automatic cover_expect_running(int unsigned pair);
  logic [31:0] status;
  u_apb.read(pair_reg(pair, OffStatus), status);
  if (status[1] || status[2])
    fail($sformatf("pair %0d status 0x%08h, expected neither fenced nor halted", pair, status));
  if (refs[pair].rollbacks != 0) fail($sformatf("pair %0d rolled back", pair));
endtask

// a manager error response to one committed line: the line is freed, the pair's manager
// record holds it and every pair runs on to its own image
task automatic cover_line_mgr_err_test();
  int unsigned pair;
  longint signed index;
  longint unsigned addr;
  ras_rec_t rec;
  pair = first_pair_arg();
  select_pairs("stream", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 512;
  start_run();
  index = cover_store_index(pair, 40);
  if (index < 0) begin
    fail("program of the pair has too few stores");
    return;
  end
  addr = traces[pair].recs[index].addr;
  $display("pair %0d: the line write of 0x%0h gets SLVERR", pair, addr);
  mgr_slverr_addr.push_back(addr & ~64'hf);
  mgr_slverr_once = 1;
  mgr_error_resp  = RespSlvErr;
  set_ras_policy(pair, 1'b0, 16'hffff, 16'hffff);
  clear_marks();
  start_cores();
  wait_done();
  check_memory();
  read_counters();
  if (mgr_slverr_addr.size() != 0) fail("test setup: no manager write carried the chosen beat");
  for (int p = 0; p < NumPairs; p++) begin
    read_record(7 * p + SrcMgr, rec);
    if (p != pair) begin
      if (rec.status[0]) fail($sformatf("pair %0d manager record holds an error", p));
      continue;
    end
    expect_record(rec, 7 * p + SrcMgr, ErrMgrResp, SevUncorrected);
    if ((rec.addr >> LineOffW) != (addr >> LineOffW))
      fail(
          $sformatf(
          "manager record address 0x%0h, the line is at 0x%0h", rec.addr, addr & ~64'(LineBytes - 1)
          ));
    cover_expect_running(p);
  end
  if (fault_fall != 0) fail("fault_no fell for a manager error");
endtask

// the region of a pair loses its allow bit while the pair's last epoch is open: that epoch
// commits afterwards and the drain frees each of its lines unissued with a firewall record
task automatic cover_drain_firewall_test();
  int unsigned pair, stable;
  logic [31:0] status;
  logic [31:0] last;
  longint unsigned beats_before, start, markers_at_end;
  ras_rec_t rec;
  pair = first_pair_arg();
  select_pairs("stream", NumPairs);

  // the other pairs run a shorter program, so none of them is still filling the buffer when
  // the pair reaches its end. A watermark or reclaim close in WFI would end the last epoch
  // early and drain its lines before the allow bit is cleared.
  for (int p = 0; p < NumPairs; p++) if (p != int'(pair)) program_of[p] = "basic";
  for (int p = 0; p < NumPairs; p++) budget[p] = 256;
  start_run();
  set_ras_policy(pair, 1'b0, 16'hffff, 16'hffff);
  clear_marks();
  wfi_end = 1;
  start_cores();

  // the cores wait in WFI at the end of the program, so only the open epoch keeps lines
  while (ctrl_in[2*pair].retired < traces[pair].n || ctrl_in[2*pair+1].retired < traces[pair].n)
    @(posedge clk);
  repeat (8) @(posedge clk);
  markers_at_end = markers_seen[2*pair];

  // the clear follows as soon as the earlier epochs have drained, while no marker has ended
  // the last one
  start = cycle;
  last = 32'hffff_ffff;
  stable = 0;
  do begin
    status = last;
    repeat (32) @(posedge clk);
    u_apb.read(pair_reg(pair, OffStatus), last);
    stable = (last[26:16] == status[26:16]) ? stable + 1 : 0;
  end while (stable < 4 && last[26:16] != 0 && markers_seen[2*pair] == markers_at_end &&
             cycle - start < 20000);
  $display("[%0d] pair %0d waits in WFI with %0d open lines, %0d markers since its end", cycle,
           pair, last[26:16], markers_seen[2*pair] - markers_at_end);
  if (markers_seen[2*pair] != markers_at_end)
    fail("test setup: the last epoch ended in WFI before the allow bit was cleared");
  if (last[26:16] == 0) fail("test setup: the open epoch holds no line");

  u_apb.write(RegFwBase + ApbAddrW'(16 * pair + 8), 32'h0);
  repeat (4) @(posedge clk);
  beats_before = u_mem.w_beats_pair[pair];
  wfi_end = 0;
  cover_wait_lines_empty(pair, 20000);
  if (u_mem.w_beats_pair[pair] != beats_before)
    fail($sformatf(
         "pair %0d wrote %0d beats through a region that no longer allows it",
         pair,
         u_mem.w_beats_pair[pair] - beats_before
         ));
  read_record(7 * pair + SrcFirewall, rec);
  expect_record(rec, 7 * pair + SrcFirewall, ErrFirewall, SevUncorrected);
  if (pair_of(rec.addr) != int'(pair))
    fail($sformatf("firewall record address 0x%0h is outside pair %0d's window", rec.addr, pair));
  cover_expect_running(pair);

  pair_on[pair] = 0;
  wait_done();
  for (int p = 0; p < NumPairs; p++) begin
    if (!pair_on[p]) continue;
    void'(refs[p].compare_image(memory));
    cover_expect_running(p);
  end
  pair_on[pair] = 1;
endtask

// committed lines wait behind a held manager port while the pair's region loses its allow
// bit: every issue after the change is checked, so none of them reaches the manager port
task automatic cover_drain_firewall_held_test();
  int unsigned pair;
  logic [31:0] status;
  longint unsigned beats_before;
  ras_rec_t rec;
  pair = first_pair_arg();
  select_pairs("stream", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 256;
  start_run();
  set_ras_policy(pair, 1'b0, 16'hffff, 16'hffff);
  clear_marks();
  start_cores();

  // hold the manager port over the last stores of the pair
  while (ctrl_in[2*pair].retired + 400 < traces[pair].n) @(posedge clk);
  mgr_hold_writes = 1;
  while (ctrl_in[2*pair].retired < traces[pair].n + 64) @(posedge clk);
  repeat (3000) @(posedge clk);
  u_apb.read(pair_reg(pair, OffStatus), status);
  $display("[%0d] pair %0d holds %0d lines with the manager port held", cycle, pair, status[26:16]);
  if (status[26:16] == 0) fail("test setup: no committed line waits for the drain");

  u_apb.write(RegFwBase + ApbAddrW'(16 * pair + 8), 32'h0);
  repeat (4) @(posedge clk);
  beats_before = u_mem.w_beats_pair[pair];
  mgr_hold_writes = 0;
  cover_wait_lines_empty(pair, 20000);
  $display("[%0d] pair %0d: %0d manager write beats after the allow bit was cleared", cycle, pair,
           u_mem.w_beats_pair[pair] - beats_before);

  // bursts whose AW was taken before the hold may still send their beats
  if (u_mem.w_beats_pair[pair] - beats_before > 4 * BeatsPerLine)
    fail($sformatf(
         "pair %0d wrote %0d beats through a region that no longer allows it",
         pair,
         u_mem.w_beats_pair[pair] - beats_before
         ));
  read_record(7 * pair + SrcFirewall, rec);
  expect_record(rec, 7 * pair + SrcFirewall, ErrFirewall, SevUncorrected);
  cover_expect_running(pair);
endtask

// an uncorrectable word in the interrupt log: fatal record with address bit 39, the pair
// fenced, NMI and fault_n, the other pairs unharmed
task automatic cover_irq_log_fatal_test();
  int unsigned pair;
  logic [31:0] status;
  longint unsigned start;
  ras_rec_t rec;
  pair = first_pair_arg();
  select_pairs("irq_traffic", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 512;
  io_prepare();
  irq_prepare();
  io_start();
  irq_configure_all();
  set_ras_policy(pair, 1'b0, 16'hffff, 16'hffff);
  clear_marks();
  u_apb.write(RegErrInject, inject_word(InjIrqLog, pair, 1'b0, 1'b1, 3));
  repeat (1000) @(posedge clk);
  irq_raise(pair);
  start = cycle;
  while (nmi[pair] !== 1'b1 && cycle - start < 20000) @(posedge clk);
  if (nmi[pair] !== 1'b1) begin
    fail($sformatf("nmi_o[%0d] not asserted after an uncorrectable interrupt log word", pair));
    dump_status();
    return;
  end
  repeat (100) @(posedge clk);
  if (fault_n !== 1'b0) fail("fault_no not asserted for a fatal interrupt log error");
  read_record(7 * pair + SrcIoLog, rec);
  expect_record(rec, 7 * pair + SrcIoLog, ErrIoLogEcc, SevFatal);
  if (!rec.addr[39]) fail($sformatf("interrupt log record address 0x%0h lacks bit 39", rec.addr));
  u_apb.read(pair_reg(pair, OffStatus), status);
  if (!status[1]) fail($sformatf("pair %0d not fenced, status 0x%08h", pair, status));
  irq_fenced_pair[pair] = 1;

  pair_on[pair] = 0;
  wait_done();
  for (int p = 0; p < NumPairs; p++) begin
    if (!pair_on[p]) continue;
    void'(refs[p].compare_image(memory));
    cover_expect_running(p);
  end
  pair_on[pair] = 1;
endtask

// cores that wait in WFI at the end of their program end the epoch early when an interrupt
// requests a close; the interrupt is delivered at that count
task automatic cover_wfi_close_test();
  int unsigned pair, id;
  longint unsigned at, start;
  int unsigned markers_before;
  pair = first_pair_arg();
  id   = pair;
  select_pairs("irq_traffic", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 512;
  io_prepare();
  irq_prepare();
  io_start();
  irq_configure_all();
  wfi_end = 1;

  // both cores stand at the WFI with the epoch open
  while (ctrl_in[2*pair].retired < traces[pair].n || ctrl_in[2*pair+1].retired < traces[pair].n)
    @(posedge clk);
  repeat (500) @(posedge clk);
  at = ctrl_in[2*pair].retired;
  if (ctrl_in[2*pair+1].retired != at || ctrl_out[2*pair].limit <= at)
    fail($sformatf(
         "test setup: pair %0d cores at %0d and %0d with limit %0d",
         pair,
         at,
         ctrl_in[2*pair+1].retired,
         ctrl_out[2*pair].limit
         ));
  markers_before = markers_seen[2*pair];
  irq_expect_count[id] = longint'(at);
  irq_raise(id);
  start = cycle;
  while (refs[pair].irq.log_count.size() == 0 && cycle - start < 5000) @(posedge clk);
  if (markers_seen[2*pair] == markers_before)
    fail($sformatf("pair %0d sent no marker at the WFI", pair));
  if (marker_at[2*pair].size() == 0 || marker_at[2*pair][$] != at)
    fail($sformatf("pair %0d main core's last marker is not at the WFI count %0d", pair, at));
  if (refs[pair].irq.log_count.size() == 0)
    fail($sformatf("interrupt %0d not taken %0d cycles after the edge", id, cycle - start));
  repeat (200) @(posedge clk);

  // the handler's epoch ends at the budget
  wfi_end = 0;
  io_finish();
  irq_finish(1);
endtask

// a pair fails every checkpoint after it has taken an interrupt, so it is fenced with the
// interrupt still logged; its cores are reset and fence_clear then starts it as after reset
task automatic cover_fence_clear_test();
  int unsigned pair;
  logic [31:0] status;
  longint unsigned start;
  bit restored;
  pair = first_pair_arg();
  select_pairs("irq_traffic", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 512;
  io_prepare();
  irq_prepare();
  io_start();
  irq_configure_all();
  set_ras_policy(pair, 1'b0, 16'hffff, 16'hffff);
  clear_marks();
  repeat (1000) @(posedge clk);
  irq_raise(pair);
  start = cycle;
  while (refs[pair].irq.log_count.size() == 0 && cycle - start < 20000) @(posedge clk);
  if (refs[pair].irq.log_count.size() == 0) begin
    fail($sformatf("pair %0d took no interrupt", pair));
    return;
  end
  fault_kind[2*pair] = FaultCkpt;
  fault_point[2*pair] = ctrl_in[2*pair].retired + 1;
  fault_bit[2*pair] = 7;
  fault_every[2*pair] = 1;
  fault_armed[2*pair] = 1;

  status = '0;
  start = cycle;
  while (!status[1] && cycle - start < 40000) begin
    repeat (16) @(posedge clk);
    u_apb.read(pair_reg(pair, OffStatus), status);
  end
  if (!status[1]) begin
    fail($sformatf("pair %0d not fenced %0d cycles after the flips began", pair, cycle - start));
    dump_status();
    return;
  end
  irq_fenced_pair[pair] = 1;

  // the failed run and three failed replays of its epoch
  $display("[%0d] pair %0d fenced after %0d halts", cycle, pair, halts_seen[pair]);
  if (halts_seen[pair] != MaxRetries + 1)
    fail($sformatf(
         "pair %0d halted %0d times before its fence, expected %0d",
         pair,
         halts_seen[pair],
         MaxRetries + 1
         ));
  check_fence_record(pair, release_cycle);
  repeat (200) @(posedge clk);
  if (!ctrl_out[2*pair].halt || !ctrl_out[2*pair+1].halt)
    fail($sformatf("fenced pair %0d does not keep its cores halted", pair));

  // the cores are reset and stay idle, so they send no checkpoint after the clear
  for (int c = 2 * pair; c < 2 * pair + 2; c++) begin
    core_run[c]   = 0;
    core_reset[c] = 1;
  end
  repeat (2) @(posedge clk);
  for (int c = 2 * pair; c < 2 * pair + 2; c++) core_reset[c] = 0;
  refs[pair].irq = null;
  u_apb.write(pair_reg(pair, OffCtrl), 32'h3 | (32'(pair) << 4));
  start = cycle;
  restored = 0;
  while ((ctrl_out[2*pair].halt || ctrl_out[2*pair+1].halt) && cycle - start < 200) begin
    @(posedge clk);
    restored |= ctrl_out[2*pair].restore_valid || ctrl_out[2*pair+1].restore_valid;
  end
  repeat (8) @(posedge clk);
  u_apb.read(pair_reg(pair, OffStatus), status);
  $display("[%0d] pair %0d status 0x%08h after fence_clear", cycle, pair, status);
  if (status[3:0] != 4'b0001 || status[9:4] != 0)
    fail($sformatf("pair %0d status 0x%08h after fence_clear, expected enabled only", pair, status
         ));
  if (restored) fail($sformatf("pair %0d got restore words after fence_clear", pair));
  if (ctrl_out[2*pair].halt || ctrl_out[2*pair+1].halt || ctrl_out[2*pair].limit != 0 ||
      ctrl_out[2*pair+1].limit != 0)
    fail($sformatf(
         "pair %0d after fence_clear: halt %0b/%0b limit %0d/%0d, expected 0",
         pair,
         ctrl_out[2*pair].halt,
         ctrl_out[2*pair+1].halt,
         ctrl_out[2*pair].limit,
         ctrl_out[2*pair+1].limit
         ));

  pair_on[pair] = 0;
  wait_done();
  for (int p = 0; p < NumPairs; p++) begin
    if (!pair_on[p]) continue;
    void'(refs[p].compare_image(memory));
    cover_expect_running(p);
  end
  pair_on[pair] = 1;
endtask

// forced mismatches at every offset of a short sweep while every pair stores to scattered
// lines, so that rollbacks meet new allocations; the run ends at the ISA simulator's images
task automatic cover_discard_alloc_test();
  int unsigned shots;
  logic [31:0] rollbacks;
  string prog;
  if (!$value$plusargs("shots=%d", shots)) shots = 60;
  if (!$value$plusargs("prog=%s", prog)) prog = "scatter";
  select_pairs(prog, NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 256;
  start_run();
  set_ras_policy(0, 1'b0, 16'hffff, 16'hffff);
  clear_marks();
  start_cores();
  for (int k = 0; k < shots && !programs_done(); k++) begin
    int unsigned pair, halts;
    longint unsigned start;
    logic [31:0] commits, now;
    pair  = k % NumPairs;
    halts = halts_seen[pair];

    // one shot an epoch, so no epoch fails three replays
    u_apb.read(pair_reg(pair, OffCommits), commits);
    do begin
      repeat (16) @(posedge clk);
      u_apb.read(pair_reg(pair, OffCommits), now);
    end while (now == commits && !programs_done());
    if (programs_done()) break;
    repeat (20 + k % 11) @(posedge clk);
    u_apb.write(RegErrInject, inject_word(InjMismatch, pair, 1'b0, 1'b0, 0));
    start = cycle;
    while (halts_seen[pair] == halts && cycle - start < 2000) @(posedge clk);
    if (halts_seen[pair] == halts)
      fail($sformatf("forced mismatch %0d of pair %0d not taken", k, pair));
    while (ctrl_out[2*pair].halt) @(posedge clk);
  end
  wait_done();
  check_memory();
  read_counters();
  u_apb.read(pair_reg(0, OffRollbacks), rollbacks);
  if (rollbacks == 0) fail("pair 0 never rolled back");
endtask

// reset while a shared atomic holds its line lock, then the whole run again: reset clears
// the lock, so every atomic of the second run executes once
task automatic cover_reset_lock_test();
  longint unsigned start;
  bit seen;
  select_pairs("io_amo_shared", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 256;
  io_prepare();
  io_start();
  start = cycle;
  seen  = 0;
  while (!seen && cycle - start < 100000) begin
    @(posedge clk);
    seen = mgr_req.ar_valid && longint'(mgr_req.ar.addr) >= IoSharedBase &&
        longint'(mgr_req.ar.addr) < IoSharedBase + 64'h1000;
  end
  if (!seen) begin
    fail("no shared atomic reached the manager port");
    return;
  end
  $display("[%0d] reset with the shared read of 0x%0h on the manager port", cycle, mgr_req.ar.addr);
  rst_n <= 1'b0;
  repeat (3) @(posedge clk);
  rst_n <= 1'b1;
  repeat (4) @(posedge clk);
  for (int p = 0; p < NumPairs; p++) if (pair_on[p]) refs[p].reset();
  for (int p = 0; p < NumPairs; p++) io_dev_reads_seen[p] = 0;
  io_atomics.delete();
  reload_memory();
  devices = new();
  configure();
  io_configure();
  io_finish();
  for (int p = 0; p < NumPairs; p++) io_check_shared_amo(p);
endtask

// a program of the pair built here from its loaded trace: one record in write_every is a device
// write of 8 bytes, and with shared_every set every that many records one is an AtomicLoad ADD
// on the pair's own word of the shared page; the rest touch no memory
function automatic void cover_build_program(int unsigned pair, int unsigned records,
                                            int unsigned shared_every,
                                            int unsigned write_every = 4);
  longint unsigned dev_base, shared_word, shared_value;
  int unsigned writes;
  dev_base = window_of(pair) + DevOffset;
  shared_word = IoSharedBase + 64'h40 * pair;
  shared_value = 0;
  writes = 0;
  traces[pair].recs = new[records];
  traces[pair].n = records;
  for (int unsigned i = 0; i < records; i++) begin
    rec_t rec;
    rec = '{default: 0};
    rec.pc = traces[pair].entry_pc + 4 * i;
    if (shared_every != 0 && i % shared_every == shared_every - 1) begin
      rec.kind  = KindAmo;
      rec.size  = 3;
      rec.addr  = shared_word;
      rec.data  = 1;
      rec.rd    = 5;
      rec.rdval = shared_value;
      rec.op    = 6'b100000;
      shared_value++;
      rec.aux = shared_value;
    end else if (i % write_every == write_every - 1) begin
      rec.kind = KindStore;
      rec.size = 3;
      rec.addr = dev_base + 8 * (writes % 64);
      rec.data = 64'hd0_0000 + writes;
      writes++;
    end
    traces[pair].recs[i] = rec;
  end
  traces[pair].end_pc = traces[pair].entry_pc + 4 * records;
  refs[pair] = new(pair, traces[pair], WindowBase + WindowSize * pair, WindowSize);
endfunction

// the shared words of the built programs end at their count of atomics
function automatic void cover_check_shared_words();
  for (int p = 0; p < NumPairs; p++) begin
    longint unsigned want, got;
    if (!pair_on[p]) continue;
    want = 0;
    for (int unsigned i = 0; i < traces[p].n; i++)
    if (traces[p].recs[i].kind == KindAmo) want = traces[p].recs[i].aux;
    got = io_word(IoSharedBase + 64'h40 * p);
    if (got != want)
      fail($sformatf("pair %0d shared word ends at %0d, %0d atomics added one each", p, got, want));
  end
endfunction

// the manager port holds its writes while the pairs make only device writes (one record in
// four, +every=N): released writes stay in the hold queue until it is full
task automatic cover_hold_full_test();
  int unsigned every;
  if (!$value$plusargs("every=%d", every) || every == 0) every = 4;
  select_pairs("stream", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 4096;
  io_prepare();
  for (int p = 0; p < NumPairs; p++) cover_build_program(p, 400, 0, every);
  attach_io_models();
  io_start();
  repeat (200) @(posedge clk);
  mgr_hold_writes = 1;
  repeat (6000) @(posedge clk);
  mgr_hold_writes = 0;
  io_finish();
endtask

// device writes ahead of shared atomics with B responses that come late: each atomic waits
// for the B of every released device write of its pair (W4)
task automatic cover_w4_test();
  select_pairs("stream", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 4096;
  io_prepare();
  for (int p = 0; p < NumPairs; p++) cover_build_program(p, 600, 29);
  attach_io_models();
  io_start();
  mgr_hold_b = 1;
  repeat (3000) @(posedge clk);
  mgr_hold_b = 0;
  io_finish();
  cover_check_shared_words();
endtask

// the program's AtomicLoad operations go out as AtomicStore and its AtomicSwaps as
// AtomicCompare with the old value as the compare value, which leaves memory as the ISA
// simulator did; the answers are not watched, as an AtomicStore has no R beat
task automatic cover_amo_forms_test();
  bit shared;
  int unsigned stores, compares;
  shared = $test$plusargs("shared");
  select_pairs(shared ? "io_amo_shared" : "io_amo", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = shared ? 256 : 64;
  io_prepare();
  io_watch = 0;
  stores   = 0;
  compares = 0;
  for (int p = 0; p < NumPairs; p++) begin
    for (int unsigned i = 0; i < traces[p].n; i++) begin
      if (traces[p].recs[i].kind != KindAmo) continue;
      if (traces[p].recs[i].op[5:4] == 2'b10) begin
        traces[p].recs[i].op = 6'b010000 | (traces[p].recs[i].op & 6'h7);
        stores++;
      end else if (traces[p].recs[i].op == 6'b110000) begin
        traces[p].recs[i].op = 6'b110001;
        compares++;
      end
    end
  end
  $display("%0d atomics sent as AtomicStore, %0d as AtomicCompare", stores, compares);
  if (stores == 0 || compares == 0) fail("test setup: the program lacks AtomicLoad or AtomicSwap");
  io_start();
  wait_done();
  check_memory();
  read_counters();
  if (shared) for (int p = 0; p < NumPairs; p++) cover_check_shared_line(p);
endtask

// the pair's shared bytes end as the ISA simulator left them
function automatic void cover_check_shared_line(int unsigned p);
  byte unsigned final_shared[longint unsigned];
  for (int unsigned i = 0; i < traces[p].n; i++) begin
    rec_t rec;
    longint unsigned value;
    rec = traces[p].recs[i];
    if (!is_shared(rec.addr)) continue;
    if (!(rec.kind == KindStore || rec.kind == KindAmo || (rec.kind == KindSc && rec.aux != 0)))
      continue;
    value = (rec.kind == KindAmo) ? rec.aux : rec.data;
    for (int b = 0; b < (1 << rec.size); b++) final_shared[rec.addr+b] = value[8*b+:8];
  end
  if (final_shared.size() == 0) fail($sformatf("pair %0d has no shared byte to check", p));
  foreach (final_shared[a])
  if (memory.read_byte(a) != final_shared[a])
    fail($sformatf(
         "pair %0d shared byte 0x%0h = 0x%02h, the ISA simulator left 0x%02h",
         p,
         a,
         memory.read_byte(
             a
         ),
         final_shared[a]
         ));
endfunction

// one upset of a kind the random upsets never place: an attribute of a checker store (+bit=N
// picks prot, cache or size), the address of a checker read, or a single-beat WRAP burst of a
// main-core store, which the port refuses; the pair rolls back once
task automatic cover_fault_kind_test();
  int unsigned pair, core;
  string kind_name_arg;
  fault_kind_e kind;
  err_kind_e expected;
  ras_rec_t rec;
  pair = first_pair_arg();
  core = 2 * pair + 1;
  if (!$value$plusargs("kind=%s", kind_name_arg)) kind_name_arg = "attr";
  select_pairs("stream", NumPairs);
  kind = FaultAttr;
  expected = ErrMmAttr;
  if (kind_name_arg == "read") begin
    kind = FaultRead;
    expected = ErrMmRead;
    program_of[pair] = "loads";
  end
  if (kind_name_arg == "burst") core = 2 * pair;
  for (int p = 0; p < NumPairs; p++) budget[p] = 512;
  start_run();
  fault_kind[core]  = kind;
  fault_point[core] = 700;
  if (!$value$plusargs("bit=%d", fault_bit[core])) fault_bit[core] = 1;
  fault_armed[core] = 1;
  set_ras_policy(pair, 1'b0, 16'hffff, 16'hffff);
  clear_marks();
  start_cores();
  wait_done();
  check_memory();
  read_counters();
  if (fault_armed[core])
    fail($sformatf("test setup: core %0d took no %s upset", core, kind.name()));
  if (refs[pair].rollbacks != 1)
    fail($sformatf("pair %0d rolled back %0d times for one upset", pair, refs[pair].rollbacks));
  if (kind_name_arg == "burst") begin
    read_record(7 * pair + SrcFirewall, rec);
    expect_record(rec, 7 * pair + SrcFirewall, ErrBurst, SevUncorrected);
  end else begin
    read_record(7 * pair + SrcMismatch, rec);
    expect_record(rec, 7 * pair + SrcMismatch, expected, SevUncorrected);
  end
  if (pair_of(rec.addr) != int'(pair))
    fail($sformatf("record address 0x%0h is outside pair %0d's window", rec.addr, pair));
endtask

// first delivery cycle and deliveries seen in the first cycle of a halt, per pair
longint unsigned cover_irq_at   [NumPairs];
int unsigned     cover_irq_halts[NumPairs];

always @(posedge clk) begin
  for (int p = 0; p < NumPairs; p++) begin
    if (!rst_n) begin
      cover_irq_at[p] = 0;
      cover_irq_halts[p] = 0;
    end else if (ctrl_out[2*p].irq_valid && !ctrl_out[2*p].restart) begin
      if (ctrl_out[2*p].halt) cover_irq_halts[p]++;
      else if (cover_irq_at[p] == 0) cover_irq_at[p] = cycle;
    end
  end
end

// a forced mismatch timed so that the halt starts in the cycle of a delivery: the cores drop
// that delivery (K7) and the restart brings it again with the logged count (Q4). Each trial
// raises an edge and takes the boundary of its margin close. Where the main core last stopped
// for a read just short of that boundary, the manager's read data is held from the approach
// on and let through one read at a time until the core waits within NearCounts of it, and the
// shot is placed against the release of the data. Where the core last ran through, the shot
// is fired when its count comes within a number of counts of the boundary. Both the release
// offset and the count are corrected from the delivery and halt that each trial sees, and
// the trials sweep up to two cycles or two counts to either side, so that a count threshold
// of either parity is tried.
task automatic cover_irq_halt_test();
  localparam int Sweep[5] = '{0, -1, 1, -2, 2};
  localparam int unsigned NearCounts = 4;
  int unsigned pair, trial, aimed;
  int delay, aim_held, ahead_free;
  bit hold_mode;
  pair = first_pair_arg();
  select_pairs("irq_traffic", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 1024;
  io_prepare();
  irq_prepare();
  io_start();
  irq_configure_all();
  set_ras_policy(pair, 1'b0, 16'hffff, 16'hffff);
  clear_marks();
  repeat (2000) @(posedge clk);
  aim_held = 5;
  ahead_free = 6;
  hold_mode = 1;
  aimed = 0;
  for (trial = 0; trial < 60 && cover_irq_halts[pair] == 0 && !programs_done(); trial++) begin
    int unsigned id, halts, still;
    longint unsigned start, released_at, last_read;
    count_t limit_before, boundary, at_halt, last_count;
    bit held, stopped_near, timed;
    int threshold;

    id = pair + NumPairs * (trial % (NumIrqs / NumPairs - 1));
    halts = halts_seen[pair];
    cover_irq_at[pair] = 0;
    limit_before = ctrl_out[2*pair].limit;
    refs[pair].irq.raised(id);
    irq[id] <= 1'b1;
    fork
      begin
        repeat (2) @(posedge clk);
        irq[id] <= 1'b0;
      end
    join_none

    // the margin close sets the boundary
    start = cycle;
    while (ctrl_out[2*pair].limit >= limit_before && cycle - start < 200) @(posedge clk);
    boundary = ctrl_out[2*pair].limit;
    threshold = ahead_free + Sweep[aimed%5];
    if (threshold < 1) threshold = 1;
    while (ctrl_in[2*pair].retired + (hold_mode ? 16 : threshold) < boundary &&
           cycle - start < 1000)
      @(posedge clk);

    // read data one read at a time until the main core waits close to the boundary. A wait
    // counts once the pair's manager read is due at the memory, because the core's read
    // reaches the port some cycles after the core presents it.
    @(negedge clk);
    mgr_hold_r = hold_mode;
    start = cycle;
    last_read = 0;
    still = 0;
    held = 0;
    while (hold_mode && ctrl_in[2*pair].retired < boundary && cycle - start < 600) begin
      last_count = ctrl_in[2*pair].retired;
      @(negedge clk);
      if (mgr_req.ar_valid && mgr_rsp.ar_ready && mgr_req.ar.id[MgrIdW-1-:PairW] == pair_t'(pair))
        last_read = cycle;
      if (ctrl_in[2*pair].retired == last_count && reads_out[2*pair] > 0) begin
        still++;
      end else begin
        still = 0;
        last_read = 0;
      end
      if (still < 4 || last_read == 0 || cycle - last_read <= mgr_lat_max + 2) continue;
      if (ctrl_in[2*pair].retired + NearCounts >= boundary) begin
        held = 1;
        break;
      end
      mgr_hold_r = 0;
      while (ctrl_in[2*pair].retired == last_count && cycle - start < 600) @(negedge clk);
      mgr_hold_r = 1;
      still = 0;
      last_read = 0;
    end

    // shot and release in the order the aim gives, a negative aim shoots first
    delay = held ? aim_held + Sweep[aimed%5] : 0;
    released_at = cycle;
    if (delay < 0) begin
      fork
        u_apb.write(RegErrInject, inject_word(InjMismatch, pair, 1'b0, 1'b0, 0));
      join_none
      repeat (-delay) @(negedge clk);
      released_at = cycle;
      mgr_hold_r  = 0;
    end else begin
      mgr_hold_r = 0;
      repeat (delay) @(negedge clk);
      fork
        u_apb.write(RegErrInject, inject_word(InjMismatch, pair, 1'b0, 1'b0, 0));
      join_none
    end

    // a main core that stops for a read near the boundary before the halt chooses the held
    // timing for the next trial
    start = cycle;
    still = 0;
    stopped_near = held;
    while (halts_seen[pair] == halts && cycle - start < 2000) begin
      last_count = ctrl_in[2*pair].retired;
      @(posedge clk);
      still = (ctrl_in[2*pair].retired == last_count && reads_out[2*pair] > 0) ? still + 1 : 0;
      if (still >= 4 && ctrl_in[2*pair].retired < boundary &&
          ctrl_in[2*pair].retired + NearCounts >= boundary)
        stopped_near = 1;
    end
    wait fork;
    at_halt = ctrl_in[2*pair].retired;
    $display(
        "[%0d] trial %0d: %s, shot at %0d, delivery at %0d, halt at %0d, main core %0d short",
        cycle, trial, held ? "read held" : hold_mode ? "no wait near the boundary" :
        $sformatf("%0d counts ahead", threshold), delay,
        cover_irq_at[pair] == 0 ? 0 : longint'(cover_irq_at[pair]) - longint'(released_at),
        longint'(halt_rise[pair]) - longint'(released_at),
        at_halt < boundary ? boundary - at_halt : 0);
    if (cover_irq_halts[pair] != 0) break;

    // aim the halt at the delivery seen; without one the shot was early by at least the
    // cycles that the main core still needed. A delivery before the release belongs to an
    // earlier boundary, and a shot on arrival after no wait near the boundary follows neither
    // timing, so neither moves the aim.
    timed = held || !hold_mode;
    if (timed && cover_irq_at[pair] != 0 && cover_irq_at[pair] >= released_at) begin
      int late;
      late = int'(longint'(halt_rise[pair]) - longint'(cover_irq_at[pair]));
      if (held) aim_held = delay - late;
      else ahead_free = threshold + 2 * late;
      aimed++;
    end else if (timed && cover_irq_at[pair] == 0) begin
      int early;
      early = 1 + (at_halt < boundary ? int'((boundary - at_halt + 1) / 2) : 0);
      if (early > 4) early = 4;
      if (held) aim_held = delay + early;
      else ahead_free = threshold - 2 * early;
      aimed++;
    end
    if (ahead_free < 1) ahead_free = 1;
    hold_mode = stopped_near;

    // the logged interrupt commits before the next edge
    repeat (2000) @(posedge clk);
  end
  mgr_hold_r = 0;
  if (cover_irq_halts[pair] == 0)
    fail($sformatf("no delivery met the first cycle of a halt in %0d trials", trial));
  io_finish();
  irq_finish(1);
endtask

// two flipped bits in the next store buffer word written: a committed line that holds it is
// fatal for its pair, an open line rolls the pair back (+expect=open or committed). Stores
// that stream through lines leave the word to the drain, and stores that keep returning to
// one line read it back while it is open
task automatic cover_sbuf_double_test();
  string prog, want;
  bit done;
  logic [31:0] status;
  longint unsigned start;
  ras_rec_t rec;
  if (!$value$plusargs("prog=%s", prog)) prog = "stream";
  if (!$value$plusargs("expect=%s", want)) want = "committed";
  select_pairs(prog, 1);
  budget[0] = 512;
  start_run();
  set_ras_policy(0, 1'b0, 16'hffff, 16'hffff);
  clear_marks();
  start_cores();
  while (ctrl_in[0].retired < 600) @(posedge clk);
  inject(InjSbuf, 0, 1'b0, 1'b1, 9);
  wait_injected(4000, done);
  wait_record(SrcSbuf, 20000, rec);
  if (want == "committed") begin
    expect_record(rec, SrcSbuf, ErrSbufEcc, SevFatal);
    start  = cycle;
    status = '0;
    while (!status[1] && cycle - start < 2000) u_apb.read(pair_reg(0, OffStatus), status);
    if (!status[1])
      fail($sformatf("pair 0 not fenced for a committed line, status 0x%08h", status));
    if (nmi_rise[0] == 0 || fault_fall == 0)
      fail("an uncorrectable word of a committed line raised no NMI or fault_n");
  end else begin
    expect_record(rec, SrcSbuf, ErrSbufEcc, SevUncorrected);
    wait_done();
    check_memory();
    read_counters();
    if (refs[0].rollbacks == 0) fail("pair 0 did not roll back for an open line's word");
    if (fault_fall != 0) fail("fault_no fell for an open line's word");
  end
  if (pair_of(rec.addr) != 0) fail($sformatf("store buffer record address 0x%0h", rec.addr));
endtask

// a program of the pair built here: one 8-byte store to each of the given lines, each after
// an instruction that touches no memory
function automatic void cover_build_stores(int unsigned pair, longint unsigned lines[$]);
  traces[pair].recs = new[2 * lines.size()];
  traces[pair].n = 2 * lines.size();
  foreach (lines[k]) begin
    rec_t rec;
    rec = '{default: 0};
    rec.pc = traces[pair].entry_pc + 8 * k;
    traces[pair].recs[2*k] = rec;
    rec.pc += 4;
    rec.kind = KindStore;
    rec.size = 3;
    rec.addr = lines[k];
    rec.data = 64'h5a00_0000_0000 | lines[k];
    traces[pair].recs[2*k+1] = rec;
  end
  traces[pair].end_pc = traces[pair].entry_pc + 8 * lines.size();
  refs[pair] = new(pair, traces[pair], WindowBase + WindowSize * pair, WindowSize);
endfunction

// a borrower fills one set and holds hundreds of lines behind a held manager port while the
// owner of the reservations is disabled; the owner's first store then finds the set full,
// the owner is starved and the borrower closes its epoch with the margin
task automatic cover_reclaim_close_test();
  int unsigned owner, borrower;
  longint unsigned lines[$];
  logic [31:0] status;
  longint unsigned start;
  if (NumPairs < 2) begin
    fail("the reclaim run needs two pairs");
    return;
  end
  owner = 0;
  borrower = 1;
  select_pairs("stream", 2);
  for (int p = 0; p < NumPairs; p++) budget[p] = 4096;
  load_programs();
  for (int k = 0; k < 200; k++) lines.push_back(window_of(borrower) + 64'h40 * (k + 1));
  for (int k = 1; k <= 4; k++) lines.push_back(window_of(borrower) + 64'h40 * NumSets * k);
  cover_build_stores(borrower, lines);
  lines.delete();
  lines.push_back(window_of(owner));
  for (int k = 0; k < 16; k++) lines.push_back(window_of(owner) + 64'h40 * (k + 1));
  cover_build_stores(owner, lines);
  do_reset(5);
  @(posedge clk);
  configure();
  u_apb.write(pair_reg(borrower, OffBorrow), 32'h0001_0000 | 32'd512);
  u_apb.write(pair_reg(owner, OffCtrl), 32'(owner) << 4);
  clear_marks();
  mgr_hold_writes = 1;
  core_run[2*borrower] = 1;
  core_run[2*borrower+1] = 1;

  // every store of the borrower is in the buffer
  start = cycle;
  while (ctrl_in[2*borrower].retired < traces[borrower].n + 64 && cycle - start < 40000)
    @(posedge clk);
  repeat (2000) @(posedge clk);
  u_apb.read(pair_reg(borrower, OffStatus), status);
  $display("[%0d] borrower holds %0d lines with the manager port held", cycle, status[26:16]);
  if (status[26:16] <= ResvLines)
    fail($sformatf("test setup: the borrower holds %0d lines, none borrowed", status[26:16]));

  u_apb.write(pair_reg(owner, OffCtrl), 32'h1 | (32'(owner) << 4));
  core_run[2*owner]   = 1;
  core_run[2*owner+1] = 1;
  repeat (3000) @(posedge clk);
  u_apb.read(pair_reg(owner, OffStatus), status);
  $display("[%0d] owner holds %0d lines with the manager port held", cycle, status[26:16]);
  mgr_hold_writes = 0;
  wait_done();
  check_memory();
  read_counters();
endtask

// cacheable reads wait inside the block for the pair's only read credit while its region
// loses the allow bit: each is refused at issue with a firewall record, both cores get SLVERR,
// and the pair runs on once the bit is back
task automatic cover_read_issue_firewall_test();
  int unsigned pair;
  longint unsigned start;
  int unsigned accepted[2];
  longint unsigned loads[$];
  ras_rec_t rec;
  pair = first_pair_arg();
  select_pairs("stream", NumPairs);
  for (int p = 0; p < NumPairs; p++) pair_on[p] = p == pair;
  for (int p = 0; p < NumPairs; p++) budget[p] = 4096;
  load_programs();

  // twenty instructions that touch no memory, then four loads of lines never written
  traces[pair].recs = new[24];
  traces[pair].n = 24;
  for (int unsigned i = 0; i < 24; i++) begin
    rec_t step;
    step = '{default: 0};
    step.pc = traces[pair].entry_pc + 4 * i;
    if (i >= 20) begin
      step.kind = KindLoad;
      step.rd   = 7;
      step.size = 3;
      step.addr = window_of(pair) + 64'h30000 + 64'h40 * (i - 20);
      loads.push_back(step.addr);
      if (i > 20) expect_slverr_index[pair].push_back(i);
    end
    traces[pair].recs[i] = step;
  end
  traces[pair].end_pc = traces[pair].entry_pc + 4 * 24;
  refs[pair] = new(pair, traces[pair], WindowBase + WindowSize * pair, WindowSize);
  do_reset(5);
  @(posedge clk);
  configure();
  u_apb.write(pair_reg(pair, OffCredits), 32'd1);
  set_ras_policy(pair, 1'b0, 16'hffff, 16'hffff);
  clear_marks();
  mgr_lat_max = 4000;
  wfi_end = 1;
  start_cores();

  // all four loads of both cores are in the block, the first on the manager port
  accepted[0] = 0;
  accepted[1] = 0;
  start = cycle;
  while ((accepted[0] < 4 || accepted[1] < 4 || u_mem.reads_out == 0) && cycle - start < 20000)
  begin
    @(posedge clk);
    for (int k = 0; k < 2; k++)
    if (core_req[2*pair+k].ar_valid && core_rsp[2*pair+k].ar_ready) accepted[k]++;
  end
  repeat (20) @(posedge clk);
  if (accepted[0] < 4 || accepted[1] < 4 || u_mem.reads_out != 1) begin
    fail($sformatf(
         "test setup: %0d and %0d loads accepted, %0d manager reads out",
         accepted[0],
         accepted[1],
         u_mem.reads_out
         ));
    return;
  end
  u_apb.write(RegFwBase + ApbAddrW'(16 * pair + 8), 32'h0);
  mgr_lat_max = 4;
  start = cycle;
  while (io_r_errors[2*pair] < 3 && cycle - start < 20000) @(posedge clk);
  repeat (100) @(posedge clk);
  u_apb.write(RegFwBase + ApbAddrW'(16 * pair + 8), 32'h1 << pair);
  wfi_end = 0;
  wait_done();
  check_memory();
  read_counters();
  for (int c = 2 * pair; c < 2 * pair + 2; c++)
    if (io_r_errors[c] != 3 || io_r_error_resp[c] != RespSlvErr)
      fail($sformatf(
           "core %0d got %0d error responses (last %s), expected 3 SLVERR",
           c,
           io_r_errors[c],
           io_r_error_resp[c].name()
           ));
  read_record(7 * pair + SrcFirewall, rec);
  expect_record(rec, 7 * pair + SrcFirewall, ErrFirewall, SevUncorrected);
  if (rec.addr != loads[1])
    fail($sformatf(
         "firewall record address 0x%0h, the first refused load is at 0x%0h", rec.addr, loads[1]));
  cover_expect_running(pair);
endtask

// forced mismatches swept over the cycles in which shared atomics allocate their line, each
// shot timed from the marker that closes the epoch in front of one atomic; every atomic still
// executes once and the shared words end as the ISA simulator left them
task automatic cover_discard_atomic_test();
  longint unsigned counts[$];
  longint signed   base;
  select_pairs("io_amo_shared", 1);
  budget[0] = 256;
  io_prepare();
  for (int unsigned i = 0; i < traces[0].n; i++)
    if (traces[0].recs[i].kind == KindAmo && is_shared(traces[0].recs[i].addr)) counts.push_back(i);
  io_start();
  set_ras_policy(0, 1'b0, 16'hffff, 16'hffff);
  clear_marks();
  base = -1;
  foreach (counts[k]) begin
    longint unsigned target, marked;
    target = io_count(0, counts[k]);
    while (!(ctrl_in[0].marker && ctrl_in[0].retired == target) && ctrl_in[0].retired <= target &&
           !programs_done())
    @(posedge clk);
    if (ctrl_in[0].retired > target || programs_done()) continue;
    marked = cycle;

    // the first atomic gives the distance from its marker to its read on the manager port
    if (base < 0) begin
      while (!(mgr_req.ar_valid && is_shared(
          longint'(mgr_req.ar.addr)
      )) && cycle - marked < 4000)
      @(posedge clk);
      base = longint'(cycle - marked);
      $display("[%0d] shared read %0d cycles after the marker", cycle, base);
      continue;
    end
    if (base - 24 + k % 32 > 0) repeat (base - 24 + k % 32) @(posedge clk);
    u_apb.write(RegErrInject, inject_word(InjMismatch, 0, 1'b0, 1'b0, 0));
  end
  io_finish();
  io_check_shared_amo(0);
  if (refs[0].rollbacks == 0) fail("no forced mismatch rolled the pair back");
endtask

// trace index of the first write at or after from and below to, or -1
function automatic longint signed marker_first_write(int unsigned pair, longint unsigned from,
                                                     longint unsigned to);
  for (longint unsigned i = from; i < to && i < traces[pair].n; i++)
    if (traces[pair].recs[i].kind inside {KindStore, KindAmo, KindSc}) return longint'(i);
  return -1;
endfunction

// an upset in the epoch control of one core (+core=main or checker) ends its epoch +gap=N
// instructions below its limit. The pair records a marker mismatch, or an epoch mismatch when
// the main core ended early with a store before its limit, and rolls back once
task automatic cover_marker_upset_test();
  int unsigned pair, core, gap;
  string which;
  longint unsigned shot_count, shot_limit, shot_cycle, stamped;
  longint signed first_write;
  bit fired, write_between;
  logic [31:0] commits;
  ras_rec_t rec;
  pair = first_pair_arg();
  if (!$value$plusargs("core=%s", which)) which = "checker";
  core = 2 * pair + ((which == "main") ? 0 : 1);
  if (!$value$plusargs("gap=%d", gap)) gap = 1;
  select_pairs("basic", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 256;
  start_run();
  set_ras_policy(pair, 1'b0, 16'hffff, 16'hffff);
  clear_marks();
  start_cores();

  do begin
    repeat (64) @(posedge clk);
    u_apb.read(pair_reg(pair, OffCommits), commits);
  end while (commits < 2 && !programs_done());
  marker_gap[core] = gap;
  marker_armed[core] = 1;
  fired = 0;
  while (!fired && !programs_done()) begin
    @(posedge clk);
    if (ctrl_in[core].marker && ctrl_in[core].retired < ctrl_out[core].limit) begin
      fired = 1;
      shot_count = ctrl_in[core].retired;
      shot_limit = ctrl_out[core].limit;
      shot_cycle = cycle;
    end
  end
  if (!fired) begin
    fail($sformatf("test setup: core %0d never ended an epoch %0d below its limit", core, gap));
    return;
  end

  // the program takes no interrupt, so a count is a trace position
  first_write   = marker_first_write(pair, shot_count, shot_limit);
  write_between = first_write >= 0;
  $display("[%0d] core %0d ended its epoch at %0d below limit %0d, %s between", shot_cycle, core,
           shot_count, shot_limit, write_between ? "a store" : "no store");

  wait_done();
  check_memory();
  read_counters();
  if (refs[pair].rollbacks != 1)
    fail($sformatf("pair %0d rolled back %0d times for one upset", pair, refs[pair].rollbacks));
  if (halt_rise[pair] < shot_cycle)
    fail($sformatf(
         "pair %0d last halted at %0d, before the upset at %0d", pair, halt_rise[pair], shot_cycle
         ));
  for (int unsigned source = 7 * pair + SrcTimeout; source <= 7 * pair + SrcMgr; source++) begin
    read_record(source, rec);
    if (rec.status[0])
      fail($sformatf(
           "record %0d holds kind %s, the upset was a marker", source, kind_name(rec.status[8:4])));
  end
  read_record(7 * pair + SrcMismatch, rec);
  if (write_between && which == "main") begin
    expect_record(rec, 7 * pair + SrcMismatch, ErrMmEpoch, SevUncorrected);
    if (rec.addr != traces[pair].recs[first_write].addr)
      fail($sformatf(
           "epoch mismatch record address 0x%0h, the first store after the upset is at 0x%0h",
           rec.addr,
           traces[pair].recs[first_write].addr
           ));
  end else if (!write_between) begin
    expect_record(rec, 7 * pair + SrcMismatch, ErrMmMarker, SevUncorrected);
    if (rec.addr != 0)
      fail($sformatf("marker mismatch record address 0x%0h, expected 0", rec.addr));
  end else if (!(rec.status[8:4] inside {ErrMmEpoch, ErrMmMarker}) || !rec.status[0]) begin
    fail($sformatf(
         "record %0d status 0x%03h, expected an epoch or marker mismatch",
         7 * pair + SrcMismatch,
         rec.status
         ));
  end
  stamped = stamp_cycle(rec.stamp);
  if (rec.status[0] && (stamped < shot_cycle || stamped > halt_rise[pair]))
    fail($sformatf(
         "mismatch record stamped at cycle %0d, outside the upset at %0d and the halt at %0d",
         stamped,
         shot_cycle,
         halt_rise[pair]
         ));
endtask

// reads accepted and not yet answered in full, and answers after a fence_clear, per core
longint signed cover_reads_open  [NumCores];
bit            cover_answer_watch[NumCores];
int unsigned   cover_late_answers[NumCores];

always @(posedge clk) begin
  for (int c = 0; c < NumCores; c++) begin
    if (!rst_n) begin
      cover_reads_open[c]   = 0;
      cover_late_answers[c] = 0;
    end else begin
      if (core_req[c].ar_valid && core_rsp[c].ar_ready) cover_reads_open[c]++;
      if (core_rsp[c].r_valid && core_req[c].r_ready && core_rsp[c].r.last) cover_reads_open[c]--;
      if (cover_answer_watch[c] && (core_rsp[c].r_valid || core_rsp[c].b_valid))
        cover_late_answers[c]++;
    end
  end
end

// four forced mismatches under a stream of line fills fence a pair while the block still
// answers the reads of its halt. The cores are reset and fence_clear is written before the
// last answer, so the pair starts as after reset and owes nothing. With +settle the clear
// waits for the last answer, and +rerun runs the pair's program again after the clear
task automatic cover_fence_reads_test();
  int unsigned pair, shots;
  logic [31:0] status;
  longint unsigned start, fence_halt, cleared;
  longint signed open_at_clear;
  bit restored;
  ras_rec_t rec;
  pair = first_pair_arg();
  select_pairs("loads", NumPairs);
  use_l1();
  mgr_lat_max = 60;
  start_run();
  set_ras_policy(pair, 1'b0, 16'hffff, 16'hffff);
  for (int c = 0; c < NumCores; c++) cover_answer_watch[c] = 0;
  clear_marks();
  start_cores();

  // each shot goes in while the main core has fills out and before the replay can commit
  status = '0;
  shots = 0;
  fence_halt = 0;
  while (!status[1] && shots < 8 && !programs_done()) begin
    int unsigned halts;
    halts = halts_seen[pair];
    start = cycle;
    while (fills_out[2*pair] < 6 && cycle - start < 4000) @(posedge clk);
    u_apb.write(RegErrInject, inject_word(InjMismatch, pair, 1'b0, 1'b0, 0));
    shots++;
    start = cycle;
    while (halts_seen[pair] == halts && cycle - start < 2000) @(posedge clk);
    if (halts_seen[pair] == halts) begin
      fail($sformatf("forced mismatch %0d of pair %0d not taken", shots, pair));
      return;
    end
    fence_halt = halt_rise[pair];
    u_apb.read(pair_reg(pair, OffStatus), status);
    if (!status[1]) while (ctrl_out[2*pair].halt) @(posedge clk);
  end
  if (!status[1]) begin
    fail($sformatf("pair %0d not fenced after %0d forced mismatches", pair, shots));
    return;
  end
  $display("[%0d] pair %0d fenced at its halt of cycle %0d after %0d shots, %0d main reads open",
           cycle, pair, fence_halt, shots, cover_reads_open[2*pair]);
  if (shots < MaxRetries + 1)
    fail($sformatf(
         "pair %0d fenced after %0d forced mismatches, expected at least %0d",
         pair,
         shots,
         MaxRetries + 1
         ));

  if ($test$plusargs("settle")) begin
    start = cycle;
    while (cover_reads_open[2*pair] != 0 && cycle - start < 200) @(posedge clk);
  end

  // reset the cores and clear the fence at once. The specification gives no cycle for the
  // clear to take effect, so the core models stay in reset for 4 cycles after the write and
  // sink what the block sends until then
  for (int c = 2 * pair; c < 2 * pair + 2; c++) begin
    core_run[c]   = 0;
    core_reset[c] = 1;
  end
  @(posedge clk);
  u_apb.write(pair_reg(pair, OffCtrl), 32'h3 | (32'(pair) << 4));
  cleared = cycle;
  open_at_clear = cover_reads_open[2*pair];
  $display("[%0d] fence_clear written %0d cycles after the halt, %0d main reads open", cleared,
           cleared - fence_halt, open_at_clear);
  if ($test$plusargs("settle") ? (open_at_clear != 0) : (open_at_clear <= 0))
    fail($sformatf("test setup: pair %0d had %0d reads open at fence_clear", pair, open_at_clear));
  repeat (4) @(posedge clk);
  for (int c = 2 * pair; c < 2 * pair + 2; c++) begin
    core_reset[c] = 0;
    cover_answer_watch[c] = 1;
  end

  restored = 0;
  start = cycle;
  while (cycle - start < 400) begin
    @(posedge clk);
    restored |= ctrl_out[2*pair].restore_valid || ctrl_out[2*pair+1].restore_valid;
  end
  for (int c = 2 * pair; c < 2 * pair + 2; c++) begin
    cover_answer_watch[c] = 0;
    if (cover_late_answers[c] != 0)
      fail($sformatf(
           "core %0d got %0d answers after fence_clear restarted its pair", c, cover_late_answers[c]
           ));
  end
  u_apb.read(pair_reg(pair, OffStatus), status);
  if (status[3:0] != 4'b0001 || status[9:8] != 0)
    fail($sformatf("pair %0d status 0x%08h after fence_clear, expected enabled only", pair, status
         ));
  if (restored) fail($sformatf("pair %0d got restore words after fence_clear", pair));
  if (ctrl_out[2*pair].halt || ctrl_out[2*pair+1].halt || ctrl_out[2*pair].limit != 0 ||
      ctrl_out[2*pair+1].limit != 0)
    fail($sformatf(
         "pair %0d after fence_clear: halt %0b/%0b limit %0d/%0d, expected 0",
         pair,
         ctrl_out[2*pair].halt,
         ctrl_out[2*pair+1].halt,
         ctrl_out[2*pair].limit,
         ctrl_out[2*pair+1].limit
         ));
  read_record(7 * pair + SrcFence, rec);
  expect_record(rec, 7 * pair + SrcFence, ErrFence, SevFatal);
  read_record(7 * pair + SrcMismatch, rec);
  expect_record(rec, 7 * pair + SrcMismatch, ErrForced, SevUncorrected);

  if (!$test$plusargs("rerun")) begin
    pair_on[pair] = 0;
    wait_done();
    for (int p = 0; p < NumPairs; p++) begin
      if (!pair_on[p]) continue;
      void'(refs[p].compare_image(memory));
      cover_expect_running(p);
    end
    pair_on[pair] = 1;
    return;
  end

  // with +rerun the pair runs its program again from reset on a fresh copy of its window, so
  // an answer left over from before the clear shows as a wrong or unexpected R beat
  cover_wait_lines_empty(pair, 20000);
  while (u_mem.writes_out != 0) @(posedge clk);
  begin
    longint unsigned stale[$];
    foreach (memory.beats[k]) if (pair_of(k << 4) == int'(pair)) stale.push_back(k);
    foreach (stale[k]) memory.beats.delete(stale[k]);
  end
  memory.load($sformatf("%s/%s_p%0d.mem", case_dir, program_of[pair], pair));
  refs[pair] = new(pair, traces[pair], WindowBase + WindowSize * pair, WindowSize);
  core_run[2*pair] = 1;
  core_run[2*pair+1] = 1;
  wait_done();
  for (int p = 0; p < NumPairs; p++) begin
    void'(refs[p].compare_image(memory));
    cover_expect_running(p);
  end
endtask

// short epochs with every checker marker sent late (+delay=N cycles, +budget=N): each epoch
// commits only after the checker's stream, so the main core's next stream finds both of its
// buffers in use and waits on ckpt_ready; each stream still takes its 80 words in order
task automatic cover_ckpt_wait_test();
  int unsigned delay, epoch_budget;
  int unsigned waits[NumPairs];
  int unsigned taken_low[NumPairs];
  if (!$value$plusargs("delay=%d", delay)) delay = 48;
  if (!$value$plusargs("budget=%d", epoch_budget)) epoch_budget = 24;
  select_pairs("stream", NumPairs);
  for (int p = 0; p < NumPairs; p++) begin
    budget[p] = epoch_budget;
    marker_delay[2*p+1] = delay;
    waits[p] = 0;
    taken_low[p] = 0;
  end
  load_programs();
  do_reset(5);
  @(posedge clk);
  configure();
  start_cores();

  // main-core words presented against a low ckpt_ready
  while (!programs_done()) begin
    @(posedge clk);
    for (int p = 0; p < NumPairs; p++) begin
      if (!pair_on[p]) continue;
      if (ctrl_in[2*p].ckpt_valid && !ctrl_out[2*p].ckpt_ready) waits[p]++;
    end
  end
  wait_done();
  check_memory();
  read_counters();
  for (int p = 0; p < NumPairs; p++) begin
    if (!pair_on[p]) continue;
    $display("pair %0d: %0d main-core markers, %0d cycles with a checkpoint word waiting", p,
             marker_at[2*p].size(), waits[p]);
    if (waits[p] == 0)
      fail($sformatf("test setup: pair %0d never presented a checkpoint word to a low ckpt_ready", p));
    if (marker_at[2*p].size() < traces[p].n / epoch_budget)
      fail($sformatf("pair %0d sent %0d markers for %0d records at a budget of %0d", p,
                     marker_at[2*p].size(), traces[p].n, epoch_budget));
    if (refs[p].rollbacks != 0) fail($sformatf("pair %0d rolled back with no upset", p));

    // K5: a marker follows only complete streams, however long a word waited
    foreach (ckpt_words_at_marker[2*p][k])
    if (ckpt_words_at_marker[2*p][k] != longint'(k) * CkptWords)
      fail($sformatf("pair %0d marker %0d after %0d checkpoint words, %0d streams of %0d", p, k,
                     ckpt_words_at_marker[2*p][k], k, CkptWords));
  end
endtask
