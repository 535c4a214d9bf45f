// manager reads against the main-core requests that caused them (Manager port, Reads)
typedef struct {
  longint unsigned addr;
  logic [7:0]      len;
  logic [2:0]      size;
  axi_burst_e      burst;
  bit              atomic;
} release_cause_t;

localparam int unsigned ReleaseCauseDepth = 256;
localparam int unsigned ReleaseLineBeats = 4;

release_cause_t  release_causes[NumPairs][$];
longint unsigned release_ars;
longint unsigned release_ars_atomic;
longint unsigned release_ars_widened;
longint unsigned release_ars_reshaped;
longint unsigned release_ars_wrap_incr;
bit              release_strict_shapes;
int unsigned     release_ar_faults;

initial release_strict_shapes = 0;

function automatic string release_ar_text(mgr_ax_t ar);
  return $sformatf("id 0x%0h addr 0x%0h len %0d size %0d burst %0d", ar.id, ar.addr, ar.len,
                   ar.size, ar.burst);
endfunction

function automatic void release_ar_fail(string why, mgr_ax_t ar);
  release_ar_faults++;
  if (release_ar_faults <= 8) fail($sformatf("manager read %s: %s", release_ar_text(ar), why));
endfunction

// full beats from the first to the last byte of a cacheable core read (Manager port, Reads)
function automatic void release_fwd_shape(release_cause_t cause, output longint unsigned addr,
                                          output int unsigned len);
  longint unsigned span, lo, hi;
  span = (longint'(cause.len) + 1) << cause.size;
  if (cause.burst == BurstWrap) begin
    lo = cause.addr & ~(span - 1);
  end else begin
    lo = cause.addr;
  end
  hi = (cause.burst == BurstWrap) ? lo + span - 1 :
       (cause.addr & ~((longint'(1) << cause.size) - 1)) + span - 1;
  addr = lo & ~longint'(15);
  len = int'((hi >> 4) - (lo >> 4));
endfunction

function automatic void release_check_ar(mgr_ax_t ar);
  int unsigned pair, size_bytes;
  longint unsigned first, last;
  int found;
  int unsigned kind;
  release_ars++;
  pair = int'(ar.id >> MgrTrkW);
  if (pair >= NumPairs) begin
    release_ar_fail("the ID names no pair of the build", ar);
    return;
  end
  if (!(ar.burst inside {BurstIncr, BurstWrap})) release_ar_fail("burst neither INCR nor WRAP", ar);
  if (ar.len > 3) release_ar_fail("more than 4 beats", ar);
  if (ar.len != 0 && ar.size != 3'd4) release_ar_fail("a burst of beats narrower than 16 bytes", ar);

  // one line, and a wrap of 2 or 4 beats aligned to its size
  size_bytes = 1 << ar.size;
  first = longint'(ar.addr) & ~longint'(size_bytes - 1);
  last  = first + longint'(size_bytes) * (longint'(ar.len) + 1) - 1;
  if (ar.burst == BurstWrap) begin
    if (!(ar.len inside {8'd1, 8'd3}) || (longint'(ar.addr) & longint'(size_bytes - 1)) != 0)
      release_ar_fail("a wrap burst of other than 2 or 4 aligned beats", ar);
    first = longint'(ar.addr) & ~(longint'(size_bytes) * (longint'(ar.len) + 1) - 1);
    last  = first + longint'(size_bytes) * (longint'(ar.len) + 1) - 1;
  end
  if ((first >> LineOffW) != (longint'(ar.addr) >> LineOffW) ||
      (last >> LineOffW) != (longint'(ar.addr) >> LineOffW))
    release_ar_fail("bytes outside one line", ar);

  // a main-core request of the same pair on the same line. A device read keeps the core's
  // shape, an atomic reads its whole beat, and a fwd read is an INCR of full beats over the
  // bytes that the core read covers; any other shape fails only under release_strict_shapes
  found = -1;
  kind  = 0;
  for (int pass = 0; pass < 2 && found < 0; pass++) begin
    for (int k = 0; k < release_causes[pair].size() && found < 0; k++) begin
      release_cause_t cause;
      bit same_beat, same_line;
      cause = release_causes[pair][k];
      same_beat = (longint'(ar.addr) >> 4) == (cause.addr >> 4);
      same_line = (longint'(ar.addr) >> LineOffW) == (cause.addr >> LineOffW);
      if (pass == 0) begin
        if (cause.atomic) begin
          if (ar.len == 0 && same_beat) found = k;
        end else if (is_device(cause.addr)) begin
          if (longint'(ar.addr) == cause.addr && ar.len == cause.len && ar.size == cause.size &&
              ar.burst == cause.burst)
            found = k;
        end else begin
          longint unsigned want_addr;
          int unsigned want_len;
          release_fwd_shape(cause, want_addr, want_len);
          if (longint'(ar.addr) == want_addr && int'(ar.len) == want_len && ar.size == 3'd4 &&
              ar.burst == BurstIncr) begin
            found = k;
            if (!(ar.len == cause.len && ar.size == cause.size && ar.burst == cause.burst &&
                  longint'(ar.addr) == cause.addr))
              kind = 1;
          end
        end
      end else if (!cause.atomic && !is_device(cause.addr) && same_line) begin
        found = k;
        kind  = 2;
      end
    end
  end
  if (found < 0) begin
    release_ar_fail($sformatf("no request of pair %0d's main core on its line", pair), ar);
    return;
  end
  if (release_causes[pair][found].atomic) release_ars_atomic++;
  if (kind == 1) begin
    release_ars_widened++;
    if (release_causes[pair][found].burst == BurstWrap) release_ars_wrap_incr++;
  end
  if (kind == 2) begin
    release_cause_t cause;
    cause = release_causes[pair][found];
    release_ars_reshaped++;
    if (release_strict_shapes)
      release_ar_fail($sformatf(
                      "the core read was addr 0x%0h len %0d size %0d burst %0d",
                      cause.addr,
                      cause.len,
                      cause.size,
                      cause.burst
                      ), ar);
  end
  release_causes[pair].delete(found);
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    for (int p = 0; p < NumPairs; p++) release_causes[p].delete();
  end else begin
    for (int p = 0; p < NumPairs; p++) begin
      release_cause_t cause;
      if (core_req[2*p].ar_valid && core_rsp[2*p].ar_ready) begin
        cause.addr = longint'(core_req[2*p].ar.addr);
        cause.len = core_req[2*p].ar.len;
        cause.size = core_req[2*p].ar.size;
        cause.burst = core_req[2*p].ar.burst;
        cause.atomic = 0;
        release_causes[p].push_back(cause);
      end
      if (core_req[2*p].aw_valid && core_rsp[2*p].aw_ready &&
          (core_req[2*p].aw.user != '0 || core_req[2*p].aw.lock)) begin
        cause.addr = longint'(core_req[2*p].aw.addr);
        cause.len = core_req[2*p].aw.len;
        cause.size = core_req[2*p].aw.size;
        cause.burst = core_req[2*p].aw.burst;
        cause.atomic = 1;
        release_causes[p].push_back(cause);
      end

      // reads that fwd answers from the buffer leave no manager read behind
      while (release_causes[p].size() > ReleaseCauseDepth) void'(release_causes[p].pop_front());
    end
    if (mgr_req.ar_valid && mgr_rsp.ar_ready) release_check_ar(mgr_req.ar);
  end
end

final
  if (release_ars != 0)
    $display("manager reads checked for shape: %0d, %0d for atomics, %0d fwd reads widened to full beats (%0d of them from a wrap), %0d in another shape, %0d faults",
             release_ars, release_ars_atomic, release_ars_widened, release_ars_wrap_incr,
             release_ars_reshaped, release_ar_faults);

// existing traffic with every AR checked (+prog, +l1)
task automatic release_read_shapes_test();
  string prog;
  if (!$value$plusargs("prog=%s", prog)) prog = "io_mix";
  select_pairs(prog, NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 512;
  if ($test$plusargs("l1")) use_l1();
  release_strict_shapes = 1;
  bp_pct = 10;
  mgr_lat_max = 12;
  io_prepare();
  io_start();
  io_finish();
  $display("%0d manager reads checked, %0d for atomics, %0d widened to 16-byte beats", release_ars,
           release_ars_atomic, release_ars_widened);
  release_strict_shapes = 0;
  if (release_ars == 0) fail("no manager read was issued, so no shape was checked");
endtask

// stale answer to a device read across rollbacks, a fence and fence_clear (I3, Rollback,
// retries and fence)
bit release_stale_watch;
mgr_id_t release_dev_ids[NumPairs][$];

// manager reads by ID, and the held read's ID once its answer has come
localparam int unsigned ReleaseReuseReads = 2 * (1 << MgrTrkW);
int unsigned release_ids_out[mgr_id_t];
longint unsigned release_id_issued[mgr_id_t];
longint unsigned release_pair_reads[NumPairs];
bit release_new_dev[mgr_id_t];
mgr_id_t release_held_id;
bit release_held_known;
int unsigned release_held_reused;
int unsigned release_reuse_faults;

initial begin
  release_stale_watch  = 0;
  release_held_known   = 0;
  release_held_reused  = 0;
  release_reuse_faults = 0;
  for (int p = 0; p < NumPairs; p++) release_pair_reads[p] = 0;
end

// a read keeps its manager ID until its last beat, also across a discard or fence_clear of its
// pair (Requests that meet), so no AR names an ID whose read is still outstanding
always @(posedge clk) begin
  if (!rst_n) begin
    release_ids_out.delete();
    release_new_dev.delete();
  end else begin
    if (mgr_rsp.r_valid && mgr_req.r_ready && mgr_rsp.r.last) begin
      mgr_id_t id;
      id = mgr_rsp.r.id;
      if (release_ids_out.exists(id) && release_ids_out[id] != 0) release_ids_out[id]--;
      if (release_new_dev.exists(id)) release_new_dev.delete(id);
    end
    if (mgr_req.ar_valid && mgr_rsp.ar_ready) begin
      mgr_id_t id;
      longint unsigned addr;
      id   = mgr_req.ar.id;
      addr = longint'(mgr_req.ar.addr);
      if (release_stale_watch && release_ids_out.exists(id) && release_ids_out[id] != 0) begin
        release_reuse_faults++;
        if (release_reuse_faults <= 4)
          fail($sformatf(
               "manager read at 0x%0h takes ID 0x%0h, whose read issued at cycle %0d has not had its last beat",
               mgr_req.ar.addr,
               id,
               release_id_issued[id]
               ));
      end
      release_ids_out[id]   = release_ids_out.exists(id) ? release_ids_out[id] + 1 : 1;
      release_id_issued[id] = cycle;
      if (int'(id >> MgrTrkW) < NumPairs) release_pair_reads[id>>MgrTrkW]++;
      if (release_stale_watch && is_device(addr) && devices.generation_of(addr) != 0)
        release_new_dev[id] = 1;
      if (release_stale_watch && release_held_known && id == release_held_id &&
          devices.stale_answers[id>>MgrTrkW] != 0)
        release_held_reused++;
    end
  end
end

always @(posedge clk)
  if (release_stale_watch && mgr_req.ar_valid && mgr_rsp.ar_ready &&
      is_device(longint'(mgr_req.ar.addr)) && pair_of(longint'(mgr_req.ar.addr)) >= 0)
    release_dev_ids[pair_of(longint'(mgr_req.ar.addr))].push_back(mgr_req.ar.id);

always @(posedge clk)
  if (release_stale_watch)
    for (int c = 0; c < NumCores; c++)
      if (core_rsp[c].r_valid && core_req[c].r_ready &&
          core_rsp[c].r.data == eb_dev_model::StaleAnswer)
        fail($sformatf(
             "core %0d got the answer of a device read issued before fence_clear (R id %0d)",
             c,
             core_rsp[c].r.id
             ));

function automatic bit release_new_dev_out(int unsigned pair);
  foreach (release_new_dev[id]) if (int'(id >> MgrTrkW) == int'(pair)) return 1;
  return 0;
endfunction

task automatic release_stale_io_test();
  bit enough;
  int unsigned pair, target, shots, reads_before;
  longint unsigned issued, fenced, cleared, start, rerun_read, rerun_answer;
  logic [31:0] status;
  pair = first_pair_arg();
  for (int p = 0; p < NumPairs; p++) begin
    pair_on[p] = p == pair;
    program_of[p] = "io_dev";
  end
  budget[pair] = 512;
  io_prepare();
  if (devices.read_latency < 400) begin
    fail($sformatf("test setup: device read latency %0d, give +dev_read_lat of several hundred",
                   devices.read_latency));
    return;
  end
  io_start();
  set_ras_policy(pair, 1'b0, 16'hffff, 16'hffff);
  clear_marks();
  release_dev_ids[pair].delete();
  release_stale_watch = 1;

  // the third device read of the program is issued, then held by the device
  target = 2;
  start  = cycle;
  while (io_dev_reads_seen[pair] <= target && cycle - start < 100000) @(posedge clk);
  if (io_dev_reads_seen[pair] <= target) begin
    fail($sformatf("pair %0d issued %0d device reads in %0d cycles", pair,
                   io_dev_reads_seen[pair], cycle - start));
    return;
  end
  issued = cycle;
  reads_before = io_dev_reads_seen[pair];
  devices.hold_stale[pair] = 1;
  release_held_id = release_dev_ids[pair][target];
  release_held_known = 1;
  release_held_reused = 0;
  $display("[%0d] pair %0d device read %0d issued, answered after %0d cycles", cycle, pair, target,
           devices.read_latency);

  // forced mismatches until the pair is fenced, each after the previous restart
  status = '0;
  shots  = 0;
  while (!status[1] && shots < 8) begin
    int unsigned halts;
    halts = halts_seen[pair];
    u_apb.write(RegErrInject, inject_word(InjMismatch, pair, 1'b0, 1'b0, 0));
    shots++;
    start = cycle;
    while (halts_seen[pair] == halts && cycle - start < 400) @(posedge clk);
    if (halts_seen[pair] == halts) begin
      fail($sformatf("forced mismatch %0d of pair %0d raised no halt in 400 cycles", shots, pair));
      dump_ports();
      return;
    end
    u_apb.read(pair_reg(pair, OffStatus), status);
    if (!status[1]) while (ctrl_out[2*pair].halt) @(posedge clk);
  end
  fenced = cycle;
  $display("[%0d] pair %0d fenced after %0d halts, %0d cycles after the device read issued",
           cycle, pair, halts_seen[pair], fenced - issued);
  if (!status[1]) begin
    fail($sformatf("pair %0d not fenced after %0d forced mismatches", pair, shots));
    return;
  end
  if (io_dev_reads_seen[pair] != reads_before)
    fail($sformatf("pair %0d issued %0d device reads while the read at %0d was pending (I3)",
                   pair, io_dev_reads_seen[pair] - reads_before, issued));

  // the cores are held in reset across fence_clear (Rollback, retries and fence)
  for (int c = 2 * pair; c < 2 * pair + 2; c++) begin
    core_run[c]   = 0;
    core_reset[c] = 1;
  end
  @(posedge clk);
  u_apb.write(pair_reg(pair, OffCtrl), 32'h3 | (32'(pair) << 4));
  cleared = cycle;
  repeat (4) @(posedge clk);
  for (int c = 2 * pair; c < 2 * pair + 2; c++) core_reset[c] = 0;
  if (devices.stale_answers[pair] != 0)
    fail($sformatf("test setup: the held device read was answered at %0d, before fence_clear at %0d",
                   devices.stale_cycle[pair], cleared));

  // the program runs again from reset on a fresh copy of the window
  cover_wait_lines_empty(pair, 20000);
  while (u_mem.writes_out != 0) @(posedge clk);
  begin
    longint unsigned old_beats[$];
    foreach (memory.beats[k]) if (pair_of(k << 4) == int'(pair)) old_beats.push_back(k);
    foreach (old_beats[k]) memory.beats.delete(old_beats[k]);
  end
  memory.load($sformatf("%s/%s_p%0d.mem", case_dir, program_of[pair], pair));
  refs[pair] = new(pair, traces[pair], WindowBase + WindowSize * pair, WindowSize);
  refs[pair].io = new(refs[pair]);
  refs[pair].irq = new(refs[pair]);
  devices.restart(pair);
  io_dev_reads_seen[pair] = 0;
  core_run[2*pair] = 1;
  core_run[2*pair+1] = 1;
  $display("[%0d] pair %0d runs again, fence_clear at %0d", cycle, pair, cleared);

  // the new run's reads go at the memory's latency, while the held answer waits until the run
  // has issued twice as many reads as the pair has IDs and one of its device reads is
  // outstanding, so a block that had freed the held read's ID would have reused it by then
  devices.read_latency = 0;
  reads_before = release_pair_reads[pair];
  start = cycle;
  rerun_read = 0;
  do begin
    @(posedge clk);
    if (rerun_read == 0 && io_dev_reads_seen[pair] != 0) rerun_read = cycle;
    enough = release_pair_reads[pair] - reads_before >= ReleaseReuseReads;
    enough = enough && release_new_dev_out(pair);
  end while (!enough && cycle - start < 40000);
  if (!enough) begin
    fail($sformatf(
         "test setup: the new run issued %0d reads in %0d cycles, none of them a device read still outstanding at the end",
         release_pair_reads[pair] - reads_before,
         cycle - start
         ));
    return;
  end
  rerun_answer = cycle;
  devices.hold_stale[pair] = 0;
  start = cycle;
  while (devices.stale_answers[pair] == 0 && cycle - start < 2000) @(posedge clk);
  $display(
      "stale answer on ID 0x%0h at %0d (issued %0d, fence at %0d, clear at %0d, given at %0d after %0d reads of the new run), first device read of the new run issued at %0d",
      release_held_id, devices.stale_cycle[pair], issued, fenced, cleared, rerun_answer,
      release_pair_reads[pair] - reads_before, rerun_read);
  if (devices.stale_answers[pair] != 1)
    fail($sformatf(
         "the device read held over fence_clear was answered %0d times at the port",
         devices.stale_answers[pair]
         ));

  wait_done();
  check_memory();
  refs[pair].io.final_check();
  release_stale_watch = 0;
  release_held_known  = 0;
  if (devices.stale_answers[pair] != 1)
    fail($sformatf("the held device read was answered %0d times", devices.stale_answers[pair]));
  $display("ID 0x%0h of the held read taken by %0d later reads", release_held_id,
           release_held_reused);
  if (release_held_reused == 0)
    fail($sformatf("test setup: no read after the stale answer took ID 0x%0h", release_held_id));
endtask

// interrupt order and edges at delivery
task automatic release_irq_start(int unsigned pair);
  select_pairs("irq_traffic", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 512;
  io_prepare();
  irq_prepare();
  io_start();
  irq_configure_all();
endtask

// count of first deliveries of an input to a pair
function automatic int unsigned release_taken(int unsigned pair, int unsigned id);
  int unsigned taken;
  taken = 0;
  foreach (refs[pair].irq.log_id[k]) if (refs[pair].irq.log_id[k] == id) taken++;
  return taken;
endfunction

// the RAS interrupt, input 63 and a lower input all pending while the pair restores: the RAS
// interrupt first, then the lowest input, each with its own delivery (Inputs)
task automatic release_irq_ras_order_test();
  int unsigned pair, low, first, owed_63, seen;
  longint unsigned halt_at, restart_at, start;
  ras_rec_t rec;
  int unsigned order[$];
  pair = first_pair_arg();
  low  = pair;
  release_irq_start(pair);
  irq_pair_of[63] = pair;
  u_apb.write(RegIrqRoute + ApbAddrW'(4 * 63), 32'h1 | (32'(pair) << 8));
  set_ras_policy(pair, 1'b1, 16'hffff, 16'hffff);
  repeat (2000) @(posedge clk);
  clear_marks();
  first = refs[pair].irq.log_id.size();

  // a forced mismatch raises the RAS interrupt, and both edges come during the halt
  u_apb.write(RegErrInject, inject_word(InjMismatch, pair, 1'b0, 1'b0, 0));
  start = cycle;
  while (halts_seen[pair] == 0 && cycle - start < 2000) @(posedge clk);
  if (halts_seen[pair] == 0) begin
    fail($sformatf("forced mismatch of pair %0d raised no halt", pair));
    return;
  end
  halt_at = cycle;
  refs[pair].irq.raised(63);
  refs[pair].irq.raised(low);
  irq[63]  <= 1'b1;
  irq[low] <= 1'b1;
  repeat (2) @(posedge clk);
  irq[63]  <= 1'b0;
  irq[low] <= 1'b0;
  while (restarts_seen[pair] == 0 && cycle - start < 2000) @(posedge clk);
  restart_at = cycle;
  read_record(7 * pair + SrcMismatch, rec);
  expect_record(rec, 7 * pair + SrcMismatch, ErrForced, SevUncorrected);

  // the RAS pulse comes two cycles after the report (Interrupts, NMI and fault_n)
  if (stamp_cycle(rec.stamp) + RasOutputDelay >= restart_at)
    fail($sformatf("test setup: RAS interrupt raised at %0d, not before the restart at %0d",
                   stamp_cycle(rec.stamp) + RasOutputDelay, restart_at));
  $display("[%0d] halt at %0d, edges of inputs 63 and %0d at %0d, RAS interrupt at %0d, restart at %0d",
           cycle, halt_at, low, halt_at + 1, stamp_cycle(rec.stamp) + RasOutputDelay, restart_at);

  // both interrupts with ID 63 are owed, one after the other
  owed_63 = 2;
  seen = first;
  start = cycle;
  while (refs[pair].irq.log_id.size() < first + 3 && cycle - start < 40000) begin
    @(negedge clk);
    while (seen < refs[pair].irq.log_id.size()) begin
      order.push_back(refs[pair].irq.log_id[seen]);
      if (refs[pair].irq.log_id[seen] == 63) begin
        owed_63--;
        if (owed_63 != 0) refs[pair].irq.raised(63);
        u_apb.write(RegRasAck, 32'(1) << pair);
      end
      seen++;
    end
  end
  $display("pair %0d deliveries after the restart: %p", pair, order);
  if (order.size() != 3 || order[0] != 63 || order[1] != low || order[2] != 63)
    fail($sformatf(
         "pair %0d delivered %p, expected 63 (RAS), %0d, 63 (input)", pair, order, low));
  io_finish();
  irq_finish(1);
endtask

// an edge of an input in the cycle of its own irq_valid makes it pending again (Inputs)
task automatic release_irq_edge_delivery_test();
  int unsigned pair, trials, decision_hits;
  longint unsigned start;
  pair = first_pair_arg();
  if (!$value$plusargs("trials=%d", trials)) trials = 3;
  release_irq_start(pair);
  repeat (1000) @(posedge clk);
  for (int k = 0; k < trials; k++) begin
    int unsigned id, earlier;
    longint unsigned delivered_at;
    id = pair + NumPairs * (k + 1);
    earlier = release_taken(pair, id);
    irq_raise(id);
    start = cycle;
    do @(negedge clk);
    while (!(ctrl_out[2*pair].irq_valid && !ctrl_out[2*pair].restart &&
             ctrl_out[2*pair].irq_id == irq_id_t'(id)) && cycle - start < 20000);
    if (cycle - start >= 20000) begin
      fail($sformatf("pair %0d input %0d not delivered", pair, id));
      return;
    end

    // the edge is sampled at the end of the delivery cycle
    delivered_at = cycle;
    irq[id] <= 1'b1;
    @(negedge clk);
    refs[pair].irq.raised(id);
    @(negedge clk);
    irq[id] <= 1'b0;
    start = cycle;
    while (release_taken(pair, id) < earlier + 2 && cycle - start < 20000) @(posedge clk);
    $display("pair %0d input %0d: irq_valid in cycle %0d, edge in the same cycle, delivered %0d times",
             pair, id, delivered_at, release_taken(pair, id) - earlier);
    if (release_taken(pair, id) != earlier + 2)
      fail($sformatf(
           "pair %0d input %0d: an edge in the cycle of its delivery was not delivered again",
           pair,
           id
           ));
  end

  // an edge in the cycle that chooses the delivery, the one before irq_valid, makes the input
  // pending again (Inputs). An edge driven in cycle t acts in t + 1, and the block sees a core's
  // count in t + 1 as well, so an edge driven when a core reaches the boundary lands in the
  // decision cycle and irq_valid follows in t + 2. The edge is driven at the boundary or one
  // count before it, and only the trials that hit the decision cycle are checked.
  decision_hits = 0;
  for (int k = 0; k < trials; k++) begin
    int unsigned id, earlier, lead;
    bit placed, hit, early;
    id = pair + NumPairs * (k + 1 + trials);
    lead = k % 2;
    earlier = release_taken(pair, id);
    irq_raise(id);
    placed = 0;
    hit = 0;
    start = cycle;
    while (!placed && cycle - start < 20000) begin
      count_t main_count, chk_count, bound, ahead;
      @(negedge clk);
      if (ctrl_out[2*pair].irq_valid && !ctrl_out[2*pair].restart &&
          ctrl_out[2*pair].irq_id == irq_id_t'(id))
        break;
      if (ctrl_out[2*pair].irq_valid || ctrl_out[2*pair].halt) continue;
      main_count = ctrl_in[2*pair].retired;
      chk_count = ctrl_in[2*pair+1].retired;
      bound = ctrl_out[2*pair].limit;
      ahead = (main_count > chk_count) ? main_count : chk_count;
      if (ctrl_out[2*pair+1].limit == bound && ahead == bound - lead &&
          main_count <= bound && chk_count <= bound) begin
        irq[id] <= 1'b1;
        placed = 1;
      end
    end
    if (placed) begin
      @(negedge clk);
      early = ctrl_out[2*pair].irq_valid;
      @(negedge clk);
      hit = !early && ctrl_out[2*pair].irq_valid && !ctrl_out[2*pair].restart &&
          ctrl_out[2*pair].irq_id == irq_id_t'(id);
      @(negedge clk);
      if (hit) refs[pair].irq.raised(id);
      irq[id] <= 1'b0;
    end
    start = cycle;
    while (release_taken(pair, id) < earlier + 2 && cycle - start < 6000) @(posedge clk);
    if (release_taken(pair, id) < earlier + 2) refs[pair].irq.pending.delete(id);
    $display("pair %0d input %0d: edge %s the decision cycle, delivered %0d times", pair, id,
             hit ? "in" : (placed ? "before" : "not placed before"),
             release_taken(pair, id) - earlier);
    if (hit) begin
      decision_hits++;
      if (release_taken(pair, id) != earlier + 2)
        fail($sformatf("pair %0d input %0d: an edge in the decision cycle was not delivered again",
                       pair, id));
    end
  end
  if (decision_hits == 0) fail("test setup: no edge landed in a decision cycle");
  io_finish();
  irq_finish(1);
endtask

// drain pick bound at the manager port (Manager port, Writes)
task automatic release_drain_bound_test();
  int unsigned held_lines[NumPairs];
  int unsigned bound[NumPairs];
  int unsigned gap_max[NumPairs];
  int unsigned issued[NumPairs];
  int unsigned gap[NumPairs];
  int unsigned lines_total;
  longint unsigned released, excluded;
  logic [31:0] status;
  select_pairs("stream_long", NumPairs);
  for (int p = 0; p < NumPairs; p++) weight_of[p] = (p == 0) ? 4 : (p == 1 ? 2 : 1);
  merge_stores = 1;
  load_programs();
  do_reset(5);
  @(posedge clk);
  configure();
  mgr_hold_writes = 1;
  start_cores();
  repeat (8000) @(posedge clk);

  // every pair holds committed lines when the port opens
  lines_total = 0;
  for (int p = 0; p < NumPairs; p++) begin
    u_apb.read(pair_reg(p, OffStatus), status);
    held_lines[p] = status[26:16];
    lines_total += held_lines[p];
    bound[p] = 12 * ReleaseLineBeats + 16;
    for (int q = 0; q < NumPairs; q++)
      if (q != p) bound[p] += 4 * (weight_of[q] == 0 ? 1 : weight_of[q]) + ReleaseLineBeats - 1;
    gap_max[p] = 0;
    issued[p] = 0;
    gap[p] = 0;
    $display("pair %0d: weight %0d, %0d lines held at the release, bound %0d cycles", p,
             weight_of[p], held_lines[p], bound[p]);
    if (held_lines[p] < 48)
      fail($sformatf("test setup: pair %0d holds %0d lines with the manager held", p, held_lines[p]));
  end
  mgr_hold_writes = 0;
  if (!$value$plusargs("bp=%d", bp_pct)) bp_pct = 0;
  released = cycle;
  excluded = 0;

  // a pair's clock runs while it still holds a committed line that no AW of it can have
  // taken, because 12 lines wait in the drain's buffer and three more bursts are in flight
  while (1) begin
    bit any;
    bit stalled;
    @(posedge clk);
    stalled = (mgr_req.aw_valid && !mgr_rsp.aw_ready) || (mgr_req.w_valid && !mgr_rsp.w_ready) ||
        u_mem.writes_out >= MgrWrites;
    if (stalled) excluded++;
    any = 0;
    for (int p = 0; p < NumPairs; p++) begin
      if (issued[p] + 16 >= held_lines[p]) continue;
      any = 1;
      if (mgr_req.aw_valid && mgr_rsp.aw_ready && int'(mgr_req.aw.id >> MgrTrkW) == p) begin
        issued[p]++;
        if (gap[p] > gap_max[p]) gap_max[p] = gap[p];
        gap[p] = 0;
      end else if (!stalled) begin
        gap[p]++;
      end
    end
    if (!any) break;
  end
  bp_pct = 0;
  $display("drain from the release at %0d to %0d, %0d cycles stalled by the manager", released,
           cycle, excluded);
  for (int p = 0; p < NumPairs; p++) begin
    if (gap[p] > gap_max[p]) gap_max[p] = gap[p];
    $display("pair %0d: %0d AWs measured, longest wait for a pick %0d cycles, bound %0d", p,
             issued[p], gap_max[p], bound[p]);
    if (gap_max[p] > bound[p])
      fail($sformatf("pair %0d waited %0d cycles for the drain with committed lines, bound %0d",
                     p, gap_max[p], bound[p]));
  end
  wait_done();
  check_memory();
endtask

// store acceptance of one main core, by the line of each store against the previous one
typedef enum int {
  RateSame = 0,
  RateNext = 1,
  RatePage = 2,
  RateOther = 3
} release_rate_e;

localparam int unsigned RateWaits = 5;
localparam int unsigned RateSameLine = 2048;
localparam int unsigned RateStride = 128;
localparam int unsigned RateWalk = 4096;
// the head request's boundary register and three cycles of lookup (Store buffer lookup)
localparam int unsigned RateLookupCycles = 4;
// a lookup whose tag read is made from the arriving AW ends three cycles after it
localparam int unsigned RateArriveCycles = 3;

int              rate_core;
bit              rate_waiting;
bit              rate_has_prev;
bit              rate_excluded;
bit              rate_in_stride;
longint unsigned rate_present;
longint unsigned rate_line;
longint unsigned rate_prev_line;
longint unsigned rate_limit_change;
count_t          rate_limit_q;
longint unsigned rate_first;
longint unsigned rate_last;
longint unsigned rate_beats;
longint unsigned rate_stride_from;
longint unsigned rate_stride_to;
int unsigned     rate_hist[4][RateWaits];
int unsigned     rate_skipped[4];
int unsigned     rate_stride_hist[RateWaits];
int unsigned     rate_stride_skipped;
longint unsigned rate_commits[$];
longint unsigned rate_slow[4][$];
longint unsigned rate_stride_slow[$];
bit              rate_refused_at [longint unsigned];
bit              rate_refused;
int unsigned     rate_refused_hist[RateWaits];
int unsigned     rate_refused_skipped;
longint unsigned rate_refused_slow[$];

initial rate_core = -1;

function automatic release_rate_e rate_class(longint unsigned line, longint unsigned prev);
  if (line == prev) return RateSame;
  if (line != prev + 1) return RateOther;
  return ((line << LineOffW) >> 12) == ((prev << LineOffW) >> 12) ? RateNext : RatePage;
endfunction

// a commit within a few cycles of a new-line store drops its held lookup (Store buffer lookup)
function automatic bit rate_near_commit(longint unsigned at);
  foreach (rate_commits[k]) if (rate_commits[k] + 8 >= at && rate_commits[k] <= at + 8) return 1;
  return 0;
endfunction

always @(posedge clk) begin
  if (rst_n && rate_core >= 0) begin
    int c;
    c = rate_core;
    if (ctrl_out[c].limit != rate_limit_q) begin
      rate_limit_q = ctrl_out[c].limit;
      rate_limit_change = cycle;
    end
    if (!rate_waiting && core_req[c].aw_valid && core_req[c].w_valid) begin
      rate_waiting = 1;
      rate_present = cycle;
      rate_line = longint'(core_req[c].aw.addr) >> LineOffW;
      rate_in_stride = ctrl_in[c].retired >= rate_stride_from &&
          ctrl_in[c].retired < rate_stride_to;

      // a refused write is presented ahead of its store, at the same count
      rate_refused = rate_refused_at.exists(ctrl_in[c].retired) && rate_refused_at[ctrl_in[c].retired];
      if (rate_refused) rate_refused_at[ctrl_in[c].retired] = 0;
      if (rate_first == 0) rate_first = cycle;

      // the last four counts of an epoch and the first cycle after a new limit wait two cycles
      // (Acceptance)
      rate_excluded = ctrl_in[c].retired + 5 > ctrl_out[c].limit ||
          cycle < rate_limit_change + 2 || ctrl_out[c].halt;
    end
    if (rate_waiting && core_req[c].w_valid && core_rsp[c].w_ready) begin
      longint unsigned waited;
      release_rate_e kind;
      waited = cycle - rate_present;
      rate_beats++;
      rate_last = cycle;
      if (rate_refused) begin
        if (rate_excluded) rate_refused_skipped++;
        else begin
          rate_refused_hist[waited < RateWaits ? waited : RateWaits-1]++;
          if (waited != 0) rate_refused_slow.push_back(rate_present);
        end
      end
      if (rate_in_stride) begin
        if (rate_excluded) rate_stride_skipped++;
        else begin
          rate_stride_hist[waited < RateWaits ? waited : RateWaits-1]++;
          if (waited > RateLookupCycles) rate_stride_slow.push_back(rate_present);
        end
      end else if (rate_has_prev) begin
        kind = rate_class(rate_line, rate_prev_line);
        if (rate_excluded) rate_skipped[kind]++;
        else begin
          rate_hist[kind][waited < RateWaits ? waited : RateWaits-1]++;
          if (waited > (kind == RateSame ? 0 : 1)) rate_slow[kind].push_back(rate_present);
        end
      end
      rate_prev_line = rate_line;
      rate_has_prev = 1;
      rate_waiting = 0;
    end
  end
end

// stores to one line, a walk of 8-byte stores through consecutive lines across 4 KB pages,
// then one store to each line of a run
function automatic void release_build_rate(int unsigned pair);
  longint unsigned base;
  int unsigned total;
  base = window_of(pair) + 64'h10_0000;
  total = RateSameLine + RateStride + RateWalk;
  rate_stride_from = RateSameLine + RateWalk;
  rate_stride_to = total;
  traces[pair].recs = new[total];
  traces[pair].n = total;
  for (int unsigned i = 0; i < total; i++) begin
    rec_t rec;
    rec = '{default: 0};
    rec.pc = traces[pair].entry_pc + 4 * i;
    rec.kind = KindStore;
    rec.size = 3;
    if (i < RateSameLine) rec.addr = base + 8 * (i % 8);
    else if (i < rate_stride_from) rec.addr = base + 64'h4_0000 - 64'h800 + 8 * (i - RateSameLine);
    else rec.addr = base + 64'h8_0000 + LineBytes * (i - rate_stride_from);
    rec.data = 64'h5100_0000_0000_0000 | i;
    traces[pair].recs[i] = rec;
  end
  traces[pair].end_pc = traces[pair].entry_pc + 4 * total;
  refs[pair] = new(pair, traces[pair], WindowBase + WindowSize * pair, WindowSize);
endfunction

// refused writes to the gather line ahead of every eighth store to it, none with lock set, each
// answered SLVERR (Bursts and response codes)
function automatic void release_build_refused(int unsigned pair);
  shape_e kinds[6];
  int unsigned next;
  kinds = '{ShapeCross, ShapeLong, ShapeNarrowBurst, ShapeWrap3, ShapeWrapUnaligned, ShapeFixed};
  next = 0;
  shaped_writes[pair].delete();
  rate_refused_at.delete();
  for (int unsigned i = 8; i < RateSameLine; i += 8) begin
    shaped_writes[pair].push_back(rules_shape(kinds[next%6], i + 4, traces[pair].recs[i+4]));
    rate_refused_at[i+4] = 1;
    next++;
  end
endfunction

function automatic void rate_print(string name, int unsigned hist[RateWaits], int unsigned skipped,
                                   output int unsigned stores, output real per_cycle);
  int unsigned cycles;
  stores = 0;
  cycles = 0;
  for (int w = 0; w < RateWaits; w++) begin
    stores += hist[w];
    cycles += hist[w] * (w + 1);
  end
  per_cycle = cycles == 0 ? 0.0 : real'(stores) / real'(cycles);
  $display("%s: %0d stores, %.3f stores per cycle, waits 0/1/2/3/4+ cycles %0d/%0d/%0d/%0d/%0d, %0d at an epoch end",
           name, stores, per_cycle, hist[0], hist[1], hist[2], hist[3], hist[4], skipped);
endfunction

// one store per cycle from a write-through L1 core: to one line, to consecutive lines across
// 4 KB pages, then to a run of new lines (Acceptance, Store buffer lookup, Performance)
task automatic release_store_rate_test();
  int unsigned pair, stores;
  bit refused;
  real per_cycle;
  logic [31:0] commits, last_commits;
  string names[4];
  names = '{"same line", "next line", "next page", "other"};
  pair = first_pair_arg();
  for (int p = 0; p < NumPairs; p++) begin
    pair_on[p] = p == pair;
    program_of[p] = "stream";
  end
  budget[pair] = 512;

  // the run of new lines stays below the watermark, so no store waits for quota
  line_limit_of[pair] = NumLines;
  refused = $test$plusargs("refused");
  load_programs();
  release_build_rate(pair);
  rate_refused_at.delete();
  if (refused) release_build_refused(pair);
  do_reset(5);
  @(posedge clk);
  configure();
  if (refused) set_ras_policy(pair, 1'b0, 16'hffff, 16'hffff);
  rate_refused_slow.delete();
  rate_refused_skipped = 0;
  for (int w = 0; w < RateWaits; w++) rate_refused_hist[w] = 0;
  rate_waiting = 0;
  rate_has_prev = 0;
  rate_first = 0;
  rate_beats = 0;
  rate_limit_q = '0;
  rate_limit_change = 0;
  rate_commits.delete();
  rate_stride_slow.delete();
  rate_stride_skipped = 0;
  for (int w = 0; w < RateWaits; w++) rate_stride_hist[w] = 0;
  for (int k = 0; k < 4; k++) begin
    rate_skipped[k] = 0;
    rate_slow[k].delete();
    for (int w = 0; w < RateWaits; w++) rate_hist[k][w] = 0;
  end
  rate_core = 2 * pair;
  start_cores();

  // commits seen on the register port, each within the few cycles of a read
  u_apb.read(pair_reg(pair, OffCommits), last_commits);
  while (!programs_done()) begin
    u_apb.read(pair_reg(pair, OffCommits), commits);
    if (commits != last_commits) rate_commits.push_back(cycle);
    last_commits = commits;
  end
  rate_core = -1;
  wait_done();
  check_memory();

  $display("pair %0d stores: %0d beats in %0d cycles (%.3f beats per cycle, epoch ends included)",
           pair, rate_beats, rate_last - rate_first + 1,
           real'(rate_beats) / real'(rate_last - rate_first + 1));
  for (int k = 0; k < 3; k++) begin
    rate_print(names[k], rate_hist[k], rate_skipped[k], stores, per_cycle);
    if (stores == 0) fail($sformatf("test setup: no %s store was measured", names[k]));
  end
  rate_print("run of new lines", rate_stride_hist, rate_stride_skipped, stores, per_cycle);
  if (stores < RateStride / 2)
    fail($sformatf("test setup: %0d stores of the run of new lines measured", stores));

  // one beat per cycle within a line, and a store to the next line, held or in a new page,
  // takes one cycle more (Acceptance)
  if (rate_slow[RateSame].size() != 0)
    fail($sformatf("%0d stores to the gather line waited, first presented at %0d",
                   rate_slow[RateSame].size(), rate_slow[RateSame][0]));
  for (int k = RateNext; k <= RatePage; k++) begin
    int unsigned late;
    late = 0;
    foreach (rate_slow[k][s]) if (!rate_near_commit(rate_slow[k][s])) late++;
    $display("%s: %0d slow stores, %0d of them away from a commit", names[k], rate_slow[k].size(),
             late);
    if (late != 0)
      fail($sformatf("%0d %s stores away from a commit waited longer than 1 cycle", late,
                     names[k]));
  end

  // Port timing: W ready sees the AW's line, AWATOP and lock but not its size or burst, so the
  // first beat of a refused write to the gather line is taken at once like a good one
  if (refused) begin
    rate_print("refused writes to the gather line", rate_refused_hist, rate_refused_skipped,
               stores, per_cycle);
    if (stores < RateSameLine / 16)
      fail($sformatf("test setup: %0d refused writes measured", stores));
    for (int c = 2 * pair; c < 2 * pair + 2; c++)
      if (rules_refused_b[c] != shaped_writes[pair].size())
        fail($sformatf("core %0d got %0d refusals for %0d refused writes", c, rules_refused_b[c],
                       shaped_writes[pair].size()));
    if (rate_refused_slow.size() != 0)
      fail($sformatf("%0d refused writes to the gather line waited for their first beat, first presented at %0d",
                     rate_refused_slow.size(), rate_refused_slow[0]));
  end

  // a line that no held result serves is accepted when its lookup ends, four cycles after
  // the beat is presented
  begin
    int unsigned late;
    late = 0;
    foreach (rate_stride_slow[s]) if (!rate_near_commit(rate_stride_slow[s])) late++;
    $display("run of new lines: %0d slow stores, %0d of them away from a commit",
             rate_stride_slow.size(), late);
    if (late != 0)
      fail($sformatf("%0d stores of the run of new lines waited longer than %0d cycles, first presented at %0d",
                     late, RateLookupCycles, rate_stride_slow[0]));
  end
endtask

// new-line lookups of four pairs that each store once to every line of a run, each run in
// other sets than the others (Store buffer lookup, Performance)
localparam int unsigned LookupStores = 1024;
localparam int unsigned LookupSetStep = 64;
localparam int unsigned LookupHist = 10;
localparam int unsigned LookupNear = 8;

typedef struct {
  longint unsigned from;
  longint unsigned to;
} lookup_span_t;

typedef struct {
  longint unsigned at;
  bit              taken;
  bit              waiting[NumPairs];
  longint unsigned from[NumPairs];
  int unsigned     set[NumPairs];
} lookup_owed_t;

bit              lookup_on;
bit              lookup_waiting [NumPairs];
bit              lookup_excluded[NumPairs];
longint unsigned lookup_present [NumPairs];
longint unsigned lookup_line    [NumPairs];
count_t          lookup_limit_q [NumPairs];
longint unsigned lookup_limit_at[NumPairs];
longint unsigned lookup_started [NumPairs];
longint unsigned lookup_taken   [NumPairs];
int unsigned     lookup_hist    [LookupHist];
int unsigned     lookup_skipped;
longint unsigned lookup_window_from;
longint unsigned lookup_window_to;
longint unsigned lookup_window_taken;
lookup_owed_t    lookup_owed_q[$];
longint unsigned lookup_slow[$];
bit              lookup_slow_exempt[$];
lookup_span_t    lookup_commits[$];
longint unsigned lookup_free_at[$];
int unsigned     lookup_free_set[$];
longint unsigned lookup_mgr_line[mgr_id_t];

initial lookup_on = 0;

function automatic bit lookup_near_commit(longint unsigned from, longint unsigned to);
  foreach (lookup_commits[k])
    if (lookup_commits[k].from <= to + LookupNear && lookup_commits[k].to + LookupNear >= from)
      return 1;
  return 0;
endfunction

// a free in the set of a lookup in flight repeats it (Store buffer lookup)
function automatic bit lookup_near_free(int unsigned set, longint unsigned from,
                                        longint unsigned to);
  foreach (lookup_free_at[k])
    if (lookup_free_set[k] == set && lookup_free_at[k] <= to + LookupNear &&
        lookup_free_at[k] + LookupNear >= from)
      return 1;
  return 0;
endfunction


always @(posedge clk) begin
  if (rst_n && lookup_on) begin
    int unsigned taken;
    bit owed, in_window;
    taken = 0;
    owed = 0;
    in_window = lookup_window_from != 0 && lookup_window_to == 0;

    if (mgr_req.aw_valid && mgr_rsp.aw_ready)
      lookup_mgr_line[mgr_req.aw.id] = longint'(mgr_req.aw.addr) >> LineOffW;
    if (mgr_rsp.b_valid && mgr_req.b_ready && lookup_mgr_line.exists(mgr_rsp.b.id)) begin
      lookup_free_at.push_back(cycle);
      lookup_free_set.push_back(set_of(lookup_mgr_line[mgr_rsp.b.id]));
    end

    for (int p = 0; p < NumPairs; p++) begin
      int c;
      c = 2 * p;
      if (ctrl_out[c].limit != lookup_limit_q[p]) begin
        lookup_limit_q[p]  = ctrl_out[c].limit;
        lookup_limit_at[p] = cycle;
      end
      if (!lookup_waiting[p] && core_req[c].aw_valid && core_req[c].w_valid &&
          ctrl_in[c].retired < traces[p].n) begin
        lookup_waiting[p] = 1;
        lookup_present[p] = cycle;
        lookup_line[p] = longint'(core_req[c].aw.addr) >> LineOffW;
        lookup_excluded[p] = ctrl_in[c].retired + 5 > ctrl_out[c].limit ||
            cycle < lookup_limit_at[p] + 2 || ctrl_out[c].halt;
      end
      if (lookup_waiting[p] && !lookup_excluded[p] && cycle - lookup_present[p] >= RateArriveCycles)
        owed = 1;
      if (lookup_waiting[p] && core_req[c].w_valid && core_rsp[c].w_ready) begin
        longint unsigned waited;
        waited = cycle - lookup_present[p];
        taken++;
        lookup_taken[p]++;
        if (lookup_started[p] == 0) lookup_started[p] = cycle;
        if (in_window) begin
          if (lookup_excluded[p]) lookup_skipped++;
          else begin
            lookup_hist[waited < LookupHist ? waited : LookupHist-1]++;
            if (waited > RateLookupCycles + NumPairs - 1) begin
              lookup_slow.push_back(lookup_present[p]);
              lookup_slow_exempt.push_back(lookup_near_free(set_of(lookup_line[p]),
                                                            lookup_present[p], cycle));
            end
          end
        end
        lookup_waiting[p] = 0;
      end
    end

    // the window opens once every pair has had a line and closes when the first run ends
    if (lookup_window_from == 0) begin
      bit all;
      all = 1;
      for (int p = 0; p < NumPairs; p++) if (lookup_started[p] == 0) all = 0;
      if (all) lookup_window_from = cycle + 1;
    end
    if (in_window) begin
      lookup_window_taken += taken;
      for (int p = 0; p < NumPairs; p++)
        if (ctrl_in[2*p].retired + 16 >= traces[p].n) lookup_window_to = cycle;
      if (owed) begin
        lookup_owed_t entry;
        entry.at = cycle;
        entry.taken = taken != 0;
        for (int p = 0; p < NumPairs; p++) begin
          entry.waiting[p] = lookup_waiting[p];
          entry.from[p] = lookup_present[p];
          entry.set[p] = set_of(lookup_line[p]);
        end
        lookup_owed_q.push_back(entry);
      end
    end
  end
end

task automatic release_lookup_rate_test();
  logic [31:0] commits[NumPairs];
  longint unsigned last_read[NumPairs];
  int unsigned late;
  if (NumPairs < 4) begin
    fail("the lookup rate needs four pairs");
    return;
  end
  select_pairs("stream", NumPairs);
  for (int p = 0; p < NumPairs; p++) begin
    budget[p] = 64;
    line_limit_of[p] = NumLines / NumPairs;
  end
  load_programs();
  for (int p = 0; p < NumPairs; p++) begin
    longint unsigned base;
    base = window_of(p) + 64'h10_0000 + LineBytes * LookupSetStep * p;
    traces[p].recs = new[LookupStores];
    traces[p].n = LookupStores;
    for (int unsigned i = 0; i < LookupStores; i++) begin
      rec_t rec;
      rec = '{default: 0};
      rec.pc = traces[p].entry_pc + 4 * i;
      rec.kind = KindStore;
      rec.size = 3;
      rec.addr = base + LineBytes * i;
      rec.data = 64'h6c00_0000_0000_0000 | (64'(p) << 32) | i;
      traces[p].recs[i] = rec;
    end
    traces[p].end_pc = traces[p].entry_pc + 4 * LookupStores;
    refs[p] = new(p, traces[p], WindowBase + WindowSize * p, WindowSize);
  end
  do_reset(5);
  @(posedge clk);
  configure();
  for (int p = 0; p < NumPairs; p++) begin
    lookup_waiting[p] = 0;
    lookup_started[p] = 0;
    lookup_taken[p] = 0;
    lookup_limit_q[p] = '0;
    lookup_limit_at[p] = 0;
    u_apb.read(pair_reg(p, OffCommits), commits[p]);
    last_read[p] = cycle;
  end
  for (int w = 0; w < LookupHist; w++) lookup_hist[w] = 0;
  lookup_skipped = 0;
  lookup_window_from = 0;
  lookup_window_to = 0;
  lookup_window_taken = 0;
  lookup_owed_q.delete();
  lookup_on = 1;
  start_cores();

  // each commit lies between two reads of its pair's counter
  while (!programs_done()) begin
    for (int p = 0; p < NumPairs; p++) begin
      logic [31:0] now;
      u_apb.read(pair_reg(p, OffCommits), now);
      if (now != commits[p]) begin
        lookup_span_t span;
        span.from = last_read[p];
        span.to = cycle;
        lookup_commits.push_back(span);
      end
      commits[p] = now;
      last_read[p] = cycle;
    end
  end
  lookup_on = 0;
  wait_done();
  check_memory();
  read_counters();

  if (lookup_window_from == 0 || lookup_window_to <= lookup_window_from) begin
    fail("test setup: no cycle in which all four pairs stored to new lines");
    return;
  end
  $display("new lines from cycle %0d to %0d: %0d taken, %.3f lookups per cycle",
           lookup_window_from, lookup_window_to, lookup_window_taken,
           real'(lookup_window_taken) / real'(lookup_window_to - lookup_window_from + 1));
  for (int p = 0; p < NumPairs; p++) $display("pair %0d: %0d new lines", p, lookup_taken[p]);
  begin
    string text;
    text = "";
    for (int w = 0; w < LookupHist; w++) text = {text, $sformatf(" %0d", lookup_hist[w])};
    $display("new lines by wait of 0..%0d+ cycles:%s, %0d at an epoch end", LookupHist - 1, text,
             lookup_skipped);
  end
  // a cycle owes a new line while a beat has waited the three cycles of a lookup read on its
  // arrival, unless a commit or a free in the set of a waiting beat may have repeated or held
  // its lookup
  begin
    int unsigned owed, owed_taken;
    longint unsigned lost[$];
    owed = 0;
    owed_taken = 0;
    foreach (lookup_owed_q[k]) begin
      bit exempt;
      exempt = 0;
      for (int p = 0; p < NumPairs; p++)
        if (lookup_owed_q[k].waiting[p] &&
            (lookup_near_commit(lookup_owed_q[k].from[p], lookup_owed_q[k].at) ||
             lookup_near_free(lookup_owed_q[k].set[p], lookup_owed_q[k].from[p], lookup_owed_q[k].at)))
          exempt = 1;
      if (exempt) continue;
      owed++;
      if (lookup_owed_q[k].taken) owed_taken++;
      else lost.push_back(lookup_owed_q[k].at);
    end
    $display("%0d cycles owed a new line away from a commit or a free in the set, %0d of them took one (%.3f per cycle), %0d commits seen",
             owed, owed_taken, owed == 0 ? 0.0 : real'(owed_taken) / real'(owed),
             lookup_commits.size());
    if (owed == 0) fail("test setup: no cycle owed a new line");
    if (lost.size() != 0)
      fail($sformatf("%0d cycles with a beat waiting %0d cycles or more for its lookup took no new line, first at %0d",
                     lost.size(), RateArriveCycles, lost[0]));
  end

  // four cycles of lookup and a turn behind every other pair in the round robin
  late = 0;
  foreach (lookup_slow[k])
    if (!lookup_slow_exempt[k] &&
        !lookup_near_commit(lookup_slow[k], lookup_slow[k] + RateLookupCycles + NumPairs))
      late++;
  $display("%0d new lines waited longer than %0d cycles, %0d of them away from a commit or free", lookup_slow.size(),
           RateLookupCycles + NumPairs - 1, late);
  if (late != 0)
    fail($sformatf("%0d new lines away from a commit waited longer than %0d cycles, first presented at %0d",
                   late, RateLookupCycles + NumPairs - 1, lookup_slow[0]));
endtask
