// the page every pair shares for atomics and a device page no domain may use
localparam longint unsigned IoDevDenied = 64'h8800_6000;
localparam longint unsigned IoSharedBase = 64'h8900_0000;
localparam logic [ApbAddrW-1:0] RegRasBase = 16'hC00;
localparam int unsigned RasSrcFirewall = 3;
localparam int unsigned RasSrcIoLog = 5;
localparam int unsigned RasSrcMgr = 6;
localparam int unsigned IoRegionShared = 2 * NumPairs;
localparam int unsigned IoRegionDenied = 2 * NumPairs + 1;

typedef struct {
  int unsigned     pair;
  bit              device;
  longint unsigned addr;
  int unsigned     outstanding;
} io_aw_t;

typedef struct {
  longint unsigned index;
  longint unsigned addr;
  int unsigned     size;
  core_id_t        id;
} io_core_req_t;

typedef struct {
  int unsigned     pair;
  longint unsigned index;
  longint unsigned addr;
  longint unsigned value;
  longint unsigned at;
} io_event_t;

bit              io_watch;
io_aw_t          io_aw_order      [       $];
io_aw_t          io_aw_wait       [int unsigned][$];
io_core_req_t    io_rd_order      [NumPairs]    [$];
io_core_req_t    io_atom_order    [NumPairs]    [$];
io_core_req_t    io_wr_order      [NumPairs]    [$];
axi_resp_e       io_sc_result     [NumPairs]    [longint unsigned];
io_event_t       io_atomics       [       $];
io_event_t       io_device_writes [       $];
axi_resp_e       io_denied_answers[       $];
int unsigned     io_dev_reads_seen[NumPairs];
longint unsigned io_restored      [NumPairs];
int unsigned     io_restore_word  [NumPairs];

longint unsigned io_release_cycle;

bit              io_trace;

initial io_watch = 0;
initial io_trace = $test$plusargs("io_trace");

// last cycle with reset asserted, the base of the block's cycle counter
always @(posedge clk) if (!rst_n) io_release_cycle <= cycle + 1;

// trace position of the instruction at a count, each handler store taking a count of its own
function automatic longint unsigned io_position(int unsigned p, longint unsigned count);
  longint unsigned position;
  position = count;
  for (int k = 0; k < irq_taken[2*p].size(); k++) if (irq_taken[2*p][k].count < count) position--;
  return position;
endfunction

// count of the instruction at a trace position, with the interrupts taken so far
function automatic longint unsigned io_count(int unsigned p, longint unsigned position);
  longint unsigned count;
  count = position;
  for (int k = 0; k < irq_taken[2*p].size(); k++) if (irq_taken[2*p][k].count <= count) count++;
  return count;
endfunction

// manager port: device reads and writes in program order, B of every write of a pair
always @(posedge clk) begin
  if (!rst_n) begin
    io_aw_order.delete();
    io_aw_wait.delete();
  end else if (io_watch) begin
    if ((mgr_req.ar_valid && mgr_rsp.ar_ready && is_denied(
            longint'(mgr_req.ar.addr)
        )) || (mgr_req.aw_valid && mgr_rsp.aw_ready && is_denied(
            longint'(mgr_req.aw.addr)
        )))
      fail("an access to the denied page reached the manager port");
    if (mgr_req.ar_valid && mgr_rsp.ar_ready && is_device(longint'(mgr_req.ar.addr))) begin
      int unsigned p;
      p = int'(mgr_req.ar.id >> MgrTrkW);
      if (p < NumPairs && refs[p] != null && refs[p].io != null) begin
        io_dev_reads_seen[p]++;
        refs[p].io.mgr_read(longint'(mgr_req.ar.addr));
      end
    end
    if (mgr_req.aw_valid && mgr_rsp.aw_ready) begin
      io_aw_t entry;
      entry.pair = int'(mgr_req.aw.id >> MgrTrkW);
      entry.device = is_device(longint'(mgr_req.aw.addr));
      entry.addr = longint'(mgr_req.aw.addr);
      entry.outstanding = 0;
      if (entry.pair < NumPairs && refs[entry.pair] != null && refs[entry.pair].io != null) begin
        entry.outstanding = refs[entry.pair].io.mgr_writes_out;
        refs[entry.pair].io.mgr_writes_out++;
      end
      io_aw_order.push_back(entry);
      io_aw_wait[int'(mgr_req.aw.id)].push_back(entry);
      if (io_trace)
        $display(
            "[%0d] pair %0d AW id 0x%0h at 0x%0h len %0d%s",
            cycle,
            entry.pair,
            mgr_req.aw.id,
            entry.addr,
            mgr_req.aw.len,
            entry.device ? " device" : ""
        );
    end
    if (mgr_req.w_valid && mgr_rsp.w_ready && io_aw_order.size() > 0) begin
      io_aw_t entry;
      entry = io_aw_order[0];
      if (mgr_req.w.last) void'(io_aw_order.pop_front());
      if (entry.device && entry.pair < NumPairs && refs[entry.pair] != null &&
          refs[entry.pair].io != null) begin
        io_event_t event_rec;
        if (entry.outstanding != 0)
          fail($sformatf(
               "pair %0d device write at 0x%0h issued with %0d of its manager writes awaiting B",
               entry.pair,
               entry.addr,
               entry.outstanding
               ));
        if (io_trace)
          $display("[%0d] pair %0d device write W at 0x%0h", cycle, entry.pair, entry.addr);
        refs[entry.pair].io.mgr_write(entry.addr, mgr_req.w.data, mgr_req.w.strb);
        event_rec.pair = entry.pair;
        event_rec.index = 0;
        event_rec.addr = entry.addr;
        event_rec.value = mgr_req.w.data[8*(entry.addr&15)+:64];
        event_rec.at = cycle;
        io_device_writes.push_back(event_rec);
      end
    end
    if (mgr_rsp.b_valid && mgr_req.b_ready) begin
      int unsigned id;
      id = int'(mgr_rsp.b.id);
      if (io_aw_wait.exists(id) && io_aw_wait[id].size() > 0) begin
        io_aw_t entry;
        entry = io_aw_wait[id].pop_front();
        if (entry.pair < NumPairs && refs[entry.pair] != null && refs[entry.pair].io != null) begin
          refs[entry.pair].io.mgr_writes_out--;
          if (io_trace)
            $display(
                "[%0d] pair %0d B of %s write at 0x%0h",
                cycle,
                entry.pair,
                entry.device ? "device" : "line",
                entry.addr
            );
          if (entry.device) refs[entry.pair].io.device_b();
        end
      end
    end
  end
end

// main-core answers to device reads, atomics and exclusive accesses, by retired count
for (genvar p = 0; p < NumPairs; p++) begin : g_io_watch
  always @(posedge clk) begin
    if (!rst_n || ctrl_out[2*p].halt) begin
      io_rd_order[p].delete();
      io_atom_order[p].delete();
      io_wr_order[p].delete();
    end else if (io_watch && refs[p] != null && refs[p].io != null) begin
      if (core_req[2*p].ar_valid && core_rsp[2*p].ar_ready) begin
        io_core_req_t entry;
        entry.index = io_position(p, ctrl_in[2*p].retired);
        entry.addr = longint'(core_req[2*p].ar.addr);
        entry.size = core_req[2*p].ar.size;
        entry.id = core_req[2*p].ar.id;
        if (is_device(entry.addr) || core_req[2*p].ar.lock) entry.size |= 32'h100;
        if (is_denied(entry.addr)) entry.size |= 32'h200;
        io_rd_order[p].push_back(entry);
      end
      if (core_req[2*p].aw_valid && core_rsp[2*p].aw_ready) begin
        io_core_req_t entry;
        entry.index = io_position(p, ctrl_in[2*p].retired);
        entry.addr  = longint'(core_req[2*p].aw.addr);
        // a lock write of more than one beat is refused, so it is not a store-conditional
        entry.size  = (core_req[2*p].aw.lock && core_req[2*p].aw.user == '0 &&
                       core_req[2*p].aw.len == '0) ? 32'h100 : 0;
        if (is_denied(entry.addr)) entry.size |= 32'h200;
        entry.id = core_req[2*p].aw.id;
        io_wr_order[p].push_back(entry);
      end
      if (core_rsp[2*p].b_valid && core_req[2*p].b_ready && io_wr_order[p].size() > 0) begin
        io_core_req_t entry;
        entry = io_wr_order[p].pop_front();
        if (entry.size & 32'h200) io_denied_answers.push_back(core_rsp[2*p].b.resp);
        if (entry.size & 32'h100) begin
          io_sc_result[p][entry.index] = core_rsp[2*p].b.resp;
          refs[p].io.sc_result(entry.index, core_rsp[2*p].b.resp);
        end
      end
      if (core_req[2*p].aw_valid && core_rsp[2*p].aw_ready && core_req[2*p].aw.user != '0) begin
        io_core_req_t entry;
        entry.index = io_position(p, ctrl_in[2*p].retired);
        entry.addr = longint'(core_req[2*p].aw.addr);
        entry.size = core_req[2*p].aw.size;
        entry.id = core_req[2*p].aw.id;
        io_atom_order[p].push_back(entry);
      end
      if (core_rsp[2*p].r_valid && core_req[2*p].r_ready && core_rsp[2*p].r.last) begin
        io_core_req_t entry;
        bit atomic;
        atomic = io_atom_order[p].size() > 0 && io_atom_order[p][0].id == core_rsp[2*p].r.id &&
            !(io_rd_order[p].size() > 0 && io_rd_order[p][0].id == core_rsp[2*p].r.id);
        if (atomic) begin
          io_event_t event_rec;
          entry = io_atom_order[p].pop_front();
          refs[p].io.returned(entry.index, lane_value(core_rsp[2*p].r.data, entry.addr, entry.size
                              ), core_rsp[2*p].r.resp);
          event_rec.pair = p;
          event_rec.index = entry.index;
          event_rec.addr = entry.addr;
          event_rec.value = lane_value(core_rsp[2*p].r.data, entry.addr, entry.size);
          event_rec.at = cycle;
          io_atomics.push_back(event_rec);
        end else if (io_rd_order[p].size() > 0) begin
          entry = io_rd_order[p].pop_front();
          if (entry.id != core_rsp[2*p].r.id)
            fail($sformatf(
                 "pair %0d read answered with id %0d, the oldest accepted read has id %0d",
                 p,
                 core_rsp[2*p].r.id,
                 entry.id
                 ));
          if (entry.size & 32'h200) io_denied_answers.push_back(core_rsp[2*p].r.resp);
          if (entry.size & 32'h100)
            refs[p].io.returned(entry.index, lane_value(
                                core_rsp[2*p].r.data, entry.addr, entry.size & 7),
                                core_rsp[2*p].r.resp);
        end
      end
      if (core_rsp[2*p].b_valid && core_req[2*p].b_ready && core_rsp[2*p].b.resp != RespOkay)
        refs[p].io.errors_seen++;
    end
  end
end

function automatic void io_regions_setup();
  io_region_t region;
  io_regions.delete();
  region.base   = IoSharedBase;
  region.limit  = IoSharedBase + 64'hfff;
  region.shared = 1;
  region.denied = 0;
  io_regions.push_back(region);
  region.base   = IoDevDenied;
  region.limit  = IoDevDenied + 64'hfff;
  region.shared = 0;
  region.denied = 1;
  io_regions.push_back(region);
endfunction

task automatic io_region_write(int unsigned r, longint unsigned base, longint unsigned last,
                               logic [15:0] allow, logic [2:0] attr);
  u_apb.write(RegFwBase + ApbAddrW'(16 * r), 32'(base >> 12));
  u_apb.write(RegFwBase + ApbAddrW'(16 * r + 4), 32'(last >> 12));
  u_apb.write(RegFwBase + ApbAddrW'(16 * r + 8), 32'(allow));
  u_apb.write(RegFwBase + ApbAddrW'(16 * r + 12), 32'(attr));
endtask

// the shared page for every domain and a device page for none, after the device and pair
// windows of configure()
task automatic io_configure();
  logic [15:0] all;
  all = '0;
  for (int p = 0; p < NumPairs; p++) all[p] = 1'b1;
  io_region_write(IoRegionShared, IoSharedBase, IoSharedBase + 64'hfff, all, 3'b101);
  io_region_write(IoRegionDenied, IoDevDenied, IoDevDenied + 64'hfff, 16'h0, 3'b011);
endtask

task automatic io_prepare();
  // these programs end within about 60,000 cycles, so a hang is cut short
  if (!$test$plusargs("max_cycles=") && max_cycles > 200000) max_cycles = 200000;
  io_regions_setup();
  dev_regions = 1;
  load_programs();
  attach_io_models();
  for (int p = 0; p < NumPairs; p++) io_dev_reads_seen[p] = 0;
  io_atomics.delete();
  io_device_writes.delete();
  io_denied_answers.delete();
  for (int p = 0; p < NumPairs; p++) io_sc_result[p].delete();
  io_watch = 1;
endtask

task automatic io_start();
  stop_cores();
  do_reset(5);
  @(posedge clk);
  configure();
  io_configure();
  start_cores();
endtask

// the handler log must hold every first delivery once, in count order
function automatic void io_expect_handler_log();
  for (int p = 0; p < NumPairs; p++) begin
    if (!pair_on[p] || refs[p] == null || refs[p].irq == null) continue;
    refs[p].irq_expected.delete();
    foreach (refs[p].irq.log_count[k]) begin
      irq_rec_t entry;
      entry.id = refs[p].irq.log_id[k];
      entry.count = refs[p].irq.log_count[k];
      refs[p].irq_expected.push_back(entry);
    end
  end
endfunction

task automatic io_finish(bit compare = 1);
  wait_done();
  io_expect_handler_log();
  if (compare) check_memory();
  read_counters();
  for (int p = 0; p < NumPairs; p++)
    if (pair_on[p] && refs[p].io != null) refs[p].io.final_check();
endtask

task automatic io_run(string prog, int unsigned pairs);
  select_pairs(prog, pairs);
  io_prepare();
  io_start();
  io_finish();
endtask

function automatic longint unsigned io_word(longint unsigned addr);
  longint unsigned value;
  value = 0;
  for (int b = 7; b >= 0; b--) value = (value << 8) | memory.read_byte(addr + b);
  return value;
endfunction

// error record of source s: valid, kind and address
task automatic io_expect_record(int unsigned source, err_kind_e kind, int unsigned severity,
                                longint unsigned addr);
  logic [31:0] status, addr_lo;
  u_apb.read(RegRasBase + ApbAddrW'(32 * source), status);
  u_apb.read(RegRasBase + ApbAddrW'(32 * source + 4), addr_lo);
  if (!status[0] || status[8:4] != 5'(kind) || status[3:2] != 2'(severity))
    fail($sformatf(
         "error record %0d status 0x%08h, expected valid, kind %s, severity %0d",
         source,
         status,
         kind.name(),
         severity
         ));
  if (addr != 0 && addr_lo != 32'(addr))
    fail($sformatf("error record %0d address 0x%08h, expected 0x%08h", source, addr_lo, 32'(addr)
         ));
endtask

// trace index of the n-th device read of a pair's program
function automatic longint signed io_nth_device_read(int unsigned p, int unsigned n);
  int unsigned seen;
  seen = 0;
  for (int unsigned i = 0; i < traces[p].n; i++) begin
    if ((traces[p].recs[i].kind == KindLoad || traces[p].recs[i].kind == KindLoadU) && is_device(
            traces[p].recs[i].addr
        )) begin
      if (seen == n) return longint'(i);
      seen++;
    end
  end
  return -1;
endfunction

task automatic io_upsets(int unsigned points);
  inject_faults(points);
endtask

// device reads and writes of 4 and 8 bytes between ordinary loads and stores
task automatic io_device_rw_test();
  select_pairs("io_dev", NumPairs);
  for (int p = 1; p < NumPairs; p += 2) program_of[p] = "irq_traffic";
  if (NumPairs == 1) program_of[0] = "irq_traffic";
  for (int p = 0; p < NumPairs; p++) budget[p] = 512;
  io_run_prepared();
endtask

// a device read inside an epoch that rolls back: issued once, the replay returns its value
task automatic io_rollback_read_test();
  longint signed index;
  select_pairs("io_dev", 1);
  budget[0]   = 4096;
  mgr_lat_max = 40;
  io_prepare();
  io_start();
  index = io_nth_device_read(0, 4);
  if (index < 0) begin
    fail("program has no fifth device read");
    return;
  end

  // a store data flip a few stores after the read, inside the epoch the read opened
  fault_kind[1]  = FaultData;
  fault_point[1] = longint'(index) + 1;
  fault_bit[1]   = 3;
  fault_armed[1] = 1;
  io_finish();
  if (refs[0].rollbacks == 0) fail("the epoch of the device read never rolled back");
  if (refs[0].io.replays == 0) fail("no replay reached the logged device read");
endtask

// descriptors of four lines, each announced by doorbell device writes and followed by a
// status read, with the drain slowed: every doorbell after its descriptor's lines (I2, W2)
task automatic io_doorbell_order_test();
  select_pairs("io_doorbell", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 4096;
  bp_pct = 40;
  mgr_lat_max = 30;
  io_run_prepared();
endtask

task automatic io_run_prepared();
  io_prepare();
  io_start();
  io_finish();
endtask

// every amo at 4 and 8 bytes in the pair's own region, each followed by a store to its line
task automatic io_private_amo_order_test();
  select_pairs("io_amo", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 64;
  io_run_prepared();
  if (io_atomics.size() == 0) fail("no atomic was answered");
endtask

// shared amos on the lines of a set that other pairs keep full of open lines
task automatic io_shared_atomic_full_set_test();
  select_pairs("io_setfill", NumPairs);
  program_of[0] = "io_amo_shared";
  for (int p = 0; p < NumPairs; p++) budget[p] = 8192;
  budget[0] = 128;
  io_prepare();
  io_start();
  io_finish();
  io_check_shared_amo(0);
endtask

// shared amos and lr/sc: each pair works on its own line of the shared page, so the results
// equal the isa simulator's
task automatic io_shared_amo_test();
  select_pairs("io_amo_shared", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 256;
  io_run_prepared();
  for (int p = 0; p < NumPairs; p++) io_check_shared_amo(p);
endtask

// lr/sc increments, each pair on its own line: with no other pair on the line every
// reservation holds, so the loads and the outcomes are the isa simulator's
task automatic io_lrsc_test(string prog);
  select_pairs(prog, NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 128;
  io_run_prepared();
  for (int p = 0; p < NumPairs; p++) if (pair_on[p]) io_check_lrsc(p);
endtask

function automatic void io_check_lrsc(int unsigned p);
  int unsigned lr, sc;
  lr = 0;
  sc = 0;
  for (int unsigned i = 0; i < traces[p].n; i++) begin
    if (traces[p].recs[i].kind == KindLr) begin
      lr++;
      if (!refs[p].io.first_resp.exists(i))
        fail($sformatf("pair %0d LR at position %0d got no answer", p, i));
    end
    if (traces[p].recs[i].kind == KindSc) begin
      sc++;
      if (!io_sc_result[p].exists(i))
        fail($sformatf("pair %0d SC at position %0d got no B", p, i));
    end
  end
  if (lr == 0 || sc == 0) fail($sformatf("pair %0d program has %0d LR and %0d SC", p, lr, sc));
endfunction

// the returned values of a pair's atomics equal the isa simulator's, and its shared line
// ends as the simulator left it
function automatic void io_check_shared_amo(int unsigned p);
  int unsigned checked;
  checked = 0;
  foreach (io_atomics[k]) begin
    rec_t rec;
    if (io_atomics[k].pair != p) continue;
    rec = traces[p].recs[io_atomics[k].index];
    checked++;
    if (rec.rd != 0 && io_atomics[k].value != (rec.rdval & ((rec.size < 3) ?
        (64'd1 << (8 << rec.size)) - 1 : ~64'd0)))
      fail($sformatf(
           "pair %0d atomic at position %0d returned 0x%0h, the ISA simulator 0x%0h",
           p,
           io_atomics[k].index,
           io_atomics[k].value,
           rec.rdval
           ));
  end
  begin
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
  end
  if (checked == 0) fail($sformatf("pair %0d: no atomic answer was seen", p));
endfunction

// two pairs add one to the same word ROUNDS times each: the word ends 2 x ROUNDS higher and
// the old values are every value from 0 to 2 x ROUNDS - 1 exactly once
task automatic io_shared_atomic_race_test();
  int unsigned adds;
  bit seen[longint unsigned];
  longint unsigned word;
  select_pairs("io_race", (NumPairs > 1) ? 2 : 1);
  for (int p = 0; p < NumPairs; p++) budget[p] = 96;
  io_prepare();
  for (int p = 0; p < NumPairs; p++) if (refs[p] != null) refs[p].io.spike_values = 0;
  io_start();
  io_finish();
  adds = 0;
  for (int p = 0; p < NumPairs; p++)
    if (pair_on[p])
      for (int unsigned i = 0; i < traces[p].n; i++) if (rec_is_atomic(traces[p].recs[i])) adds++;
  foreach (io_atomics[k]) begin
    if (seen.exists(io_atomics[k].value))
      fail($sformatf("old value %0d returned twice (lost update)", io_atomics[k].value));
    seen[io_atomics[k].value] = 1;
    if (io_atomics[k].value >= adds)
      fail($sformatf("old value %0d beyond %0d adds", io_atomics[k].value, adds));
  end
  if (io_atomics.size() != adds)
    fail($sformatf("%0d atomic answers for %0d adds", io_atomics.size(), adds));
  word = io_word(IoSharedBase + 128);
  if (word != adds) fail($sformatf("shared word ends at %0d, expected %0d", word, adds));
  else $display("shared word ends at %0d after %0d adds", word, adds);
endtask

// two pairs take a spinlock with amoswap, write four device registers, release with a
// store: the device sees each critical section whole and in the order the lock was taken
task automatic io_device_write_release_test();
  io_event_t grants[$];
  select_pairs("io_spinlock", (NumPairs > 1) ? 2 : 1);
  for (int p = 0; p < NumPairs; p++) budget[p] = 512;
  io_prepare();
  io_start();
  io_finish();
  foreach (io_atomics[k]) begin
    if (io_atomics[k].value != 0)
      fail($sformatf(
           "pair %0d found the lock taken at position %0d; the trace-driven core cannot spin, so the run is inconclusive",
           io_atomics[k].pair,
           io_atomics[k].index
           ));
    else grants.push_back(io_atomics[k]);
  end
  if (io_device_writes.size() != 4 * grants.size())
    fail(
        $sformatf(
        "%0d device writes for %0d critical sections of 4", io_device_writes.size(), grants.size()
        ));
  for (int s = 0; s < grants.size() && 4 * s + 3 < io_device_writes.size(); s++) begin
    for (int w = 0; w < 4; w++) begin
      io_event_t seen;
      seen = io_device_writes[4*s+w];
      if (seen.pair != grants[s].pair || (seen.value & 8'hff) != w)
        fail($sformatf(
             "device write %0d from pair %0d (register %0d), lock order expects pair %0d register %0d",
             4 * s + w,
             seen.pair,
             seen.value & 8'hff,
             grants[s].pair,
             w
             ));
      if (seen.at < grants[s].at)
        fail($sformatf(
             "device write %0d of pair %0d before it took the lock", 4 * s + w, seen.pair));
    end
  end
endtask

// a device read and a device write to a page whose region allows no domain: both are
// answered SLVERR, nothing reaches the manager port, and the firewall record holds the address
task automatic io_firewall_test();
  longint signed read_index;
  longint signed write_index;
  select_pairs("io_denied", 1);
  io_prepare();
  read_index  = -1;
  write_index = -1;
  for (int unsigned i = 0; i < traces[0].n; i++) begin
    if (!is_denied(traces[0].recs[i].addr)) continue;
    if (traces[0].recs[i].kind == KindStore) write_index = i;
    else read_index = i;
  end
  if (read_index < 0 || write_index < 0) begin
    fail("program makes no read and no write of the denied page");
    return;
  end
  expect_slverr_index[0].push_back(read_index);
  expect_slverr_index[0].push_back(write_index);
  io_start();
  io_finish();
  if (io_denied_answers.size() != 2)
    fail($sformatf(
         "%0d answers to the denied read and write, expected 2", io_denied_answers.size()));
  foreach (io_denied_answers[k])
    if (io_denied_answers[k] != RespSlvErr)
      fail($sformatf("denied access answered %s, expected SLVERR", io_denied_answers[k].name()));
  io_expect_record(7 * 0 + RasSrcFirewall, ErrFirewall, 1, traces[0].recs[write_index].addr);
endtask

// reset while device reads are outstanding, then a device read of every core in the first
// cycle after the release: no region is enabled, so each is answered DECERR and nothing
// reaches the manager port; then the whole run again, each device read once
task automatic io_reset_mid_test();
  int unsigned mgr_requests;
  select_pairs("io_dev", NumPairs);
  mgr_lat_max = 200;
  io_prepare();
  io_start();
  begin
    longint unsigned start;
    start = cycle;
    while (!(u_mem.reads_out > 0 && io_dev_reads_seen[0] > 2) && cycle - start < 100000)
    @(posedge clk);
    if (cycle - start >= 100000) fail("no device read outstanding to reset under");
  end
  $display("[%0d] reset with %0d manager reads outstanding", cycle, u_mem.reads_out);
  // the probes are armed while reset is asserted, so they go out in the first open cycle
  rst_n <= 1'b0;
  @(posedge clk);
  for (int c = 0; c < NumCores; c++) begin
    probe_first[c] = pair_on[c/2];
    probe_addr[c]  = window_of(c / 2) + DevOffset + 64'h10;
    probe_done[c]  = 0;
  end
  repeat (2) @(posedge clk);
  rst_n <= 1'b1;
  mgr_requests = 0;
  repeat (40) begin
    @(posedge clk);
    if ((mgr_req.ar_valid && mgr_rsp.ar_ready) || (mgr_req.aw_valid && mgr_rsp.aw_ready))
      mgr_requests++;
  end
  for (int c = 0; c < NumCores; c++)
    if (pair_on[c/2] && probe_done[c] != 2)
      fail($sformatf("core %0d device read in the first cycle after reset got no answer", c));
  if (mgr_requests != 0)
    fail($sformatf("%0d manager requests between the reset and the configuration", mgr_requests));
  for (int p = 0; p < NumPairs; p++) if (pair_on[p]) refs[p].reset();
  for (int p = 0; p < NumPairs; p++) io_dev_reads_seen[p] = 0;
  reload_memory();
  devices = new();
  mgr_lat_max = 8;
  configure();
  io_configure();
  io_finish();
endtask

// error injection into the i/o log. The answer to the core is read back from the log, so
// the first read-back finds the flip. One flipped bit is corrected and recorded, and a
// replay of the read returns the corrected value; two are fatal: NMI within 24 cycles and
// fault_n within 48 cycles of the recorded time stamp, the pair fenced, the others unharmed
task automatic io_log_ecc_test(bit double_bit);
  longint signed index;
  longint unsigned nmi_at;
  longint unsigned fault_at;
  logic [31:0] status;
  logic [31:0] stamp;
  select_pairs("io_dev", NumPairs);
  budget[0] = 4096;
  io_prepare();
  io_start();
  u_apb.write(RegErrInject,
              32'h1 | (32'(InjIoLog) << 4) | (32'(double_bit) << 13) | (32'd5 << 16));
  if (!double_bit) begin
    index = io_nth_device_read(0, 0);
    fault_kind[1] = FaultData;
    fault_point[1] = longint'(index) + 1;
    fault_bit[1] = 2;
    fault_armed[1] = 1;
    io_finish();
    io_expect_record(7 * 0 + RasSrcIoLog, ErrIoLogEcc, 0, 0);
    if (refs[0].io.replays == 0) fail("no replay reached the corrected log entry");
    return;
  end
  while (nmi[0] !== 1'b1 && cycle < max_cycles) @(posedge clk);
  nmi_at = cycle;
  while (fault_n !== 1'b0 && cycle - nmi_at < 200) @(posedge clk);
  fault_at = cycle;
  if (fault_n !== 1'b0) fail("fault_n not asserted after the uncorrectable I/O log error");
  io_expect_record(7 * 0 + RasSrcIoLog, ErrIoLogEcc, 2, 0);

  // the block's cycle counter starts at the synchronized release, two or three cycles after
  // the testbench sees rst_n high, so three cycles of slack are allowed
  u_apb.read(RegRasBase + ApbAddrW'(32 * RasSrcIoLog + 16), stamp);
  $display("I/O log error stamped %0d, NMI at %0d, fault_n at %0d (reset released at %0d)",
           stamp, nmi_at, fault_at, io_release_cycle);
  if (nmi_at > io_release_cycle + stamp + FatalNmiCycles + 3)
    fail($sformatf(
         "NMI %0d cycles after the stamped detection, more than %0d",
         nmi_at - io_release_cycle - stamp,
         FatalNmiCycles
         ));
  if (fault_at > io_release_cycle + stamp + FatalFaultCycles + 3)
    fail($sformatf(
         "fault_n %0d cycles after the stamped detection, more than %0d",
         fault_at - io_release_cycle - stamp,
         FatalFaultCycles
         ));
  pair_on[0] = 0;
  wait_done();
  pair_on[0] = 1;
  for (int p = 1; p < NumPairs; p++) void'(refs[p].compare_image(memory));
  if (io_dev_reads_seen[0] > refs[0].io.dev_reads.size())
    fail("a device read was issued again after the I/O log error");
  u_apb.read(pair_reg(0, OffStatus), status);
  if (!status[1])
    fail($sformatf("pair 0 not fenced after a fatal I/O log error, status 0x%08h", status));
endtask

// manager error responses to a device read and a device write
task automatic io_mgr_err_test(bit on_write);
  longint signed index;
  select_pairs("io_dev", 1);
  io_prepare();
  index = io_nth_device_read(0, 2);
  if (on_write) begin
    for (int unsigned i = 0; i < traces[0].n; i++)
    if (traces[0].recs[i].kind == KindStore && is_device(traces[0].recs[i].addr)) begin
      index = i;
      break;
    end
  end
  mgr_slverr_addr.push_back(traces[0].recs[index].addr & ~64'hf);
  mgr_slverr_once = 1;
  if (!on_write) begin
    refs[0].io.allow_error[index] = 1;
    expect_slverr_index[0].push_back(longint'(index));
  end
  io_start();
  io_finish(0);
  if (!on_write && (!refs[0].io.first_resp.exists(
          index
      ) || refs[0].io.first_resp[index] != RespSlvErr))
    fail($sformatf("device read at position %0d was not answered SLVERR", index));
  io_expect_record(7 * 0 + RasSrcMgr, ErrMgrResp, 1, traces[0].recs[index].addr);
endtask

// error responses that each core saw on R
int unsigned io_r_errors[NumCores];
axi_resp_e   io_r_error_resp[NumCores];

always @(posedge clk) begin
  for (int c = 0; c < NumCores; c++) begin
    if (!rst_n) io_r_errors[c] = 0;
    else if (core_rsp[c].r_valid && core_req[c].r_ready &&
             !(core_rsp[c].r.resp inside {RespOkay, RespExOkay})) begin
      io_r_errors[c]++;
      io_r_error_resp[c] = core_rsp[c].r.resp;
    end
  end
end

// a manager error response to one fwd read in the middle of a pair's program: both cores get
// SLVERR for that load, the pair's manager record holds the read, and the pair and all others
// run on to the ISA simulator's images
task automatic io_mgr_err_fwd_test();
  int unsigned pair, source;
  longint signed index;
  longint unsigned addr;
  axi_resp_e resp;
  string resp_name;
  bit stored[longint unsigned];
  bit read_before[longint unsigned];
  longint signed picks[$];
  ras_rec_t rec;
  if (!$value$plusargs("pair=%d", pair)) pair = 0;
  if (!$value$plusargs("resp=%s", resp_name)) resp_name = "slverr";
  resp = (resp_name == "decerr") ? RespDecErr : RespSlvErr;
  if (pair >= NumPairs) begin
    fail($sformatf("pair %0d is not in the build", pair));
    return;
  end
  select_pairs("io_dev", NumPairs);
  io_prepare();

  // a cacheable load of a beat that the program never stores and has not read before
  for (int unsigned i = 0; i < traces[pair].n; i++) begin
    rec_t step;
    step = traces[pair].recs[i];
    if (step.kind inside {KindStore, KindAmo, KindSc}) stored[step.addr>>4] = 1;
  end
  for (int unsigned i = 0; i < traces[pair].n; i++) begin
    rec_t step;
    step = traces[pair].recs[i];
    if (!(step.kind inside {KindLoad, KindLoadU}) || is_device(step.addr)) continue;
    if (!stored.exists(step.addr >> 4) && !read_before.exists(step.addr >> 4) && i > 0)
      picks.push_back(longint'(i));
    read_before[step.addr>>4] = 1;
  end
  if (picks.size() == 0) begin
    fail("program io_dev has no load of a beat it never stores");
    return;
  end
  index = picks[picks.size()/2];
  addr  = traces[pair].recs[index].addr;
  $display("pair %0d load at position %0d of 0x%0h gets %s from the manager port", pair, index,
           addr, resp.name());
  mgr_slverr_addr.push_back(addr & ~64'hf);
  mgr_slverr_once = 1;
  mgr_error_resp = resp;
  expect_slverr_index[pair].push_back(index);
  io_start();
  set_ras_policy(pair, 1'b0, 16'hffff, 16'hffff);
  clear_marks();
  io_finish();

  if (mgr_error_reads.size() != 1)
    fail($sformatf("%0d manager reads were answered %s, expected 1", mgr_error_reads.size(),
                   resp.name()));
  for (int c = 0; c < NumCores; c++) begin
    int unsigned want;
    want = (c / 2 == pair) ? 1 : 0;
    if (io_r_errors[c] != want)
      fail($sformatf("core %0d got %0d error responses on R, expected %0d", c, io_r_errors[c],
                     want));
    else if (want == 1 && io_r_error_resp[c] != RespSlvErr)
      fail($sformatf("core %0d got %s for the failed fwd read, expected SLVERR", c,
                     io_r_error_resp[c].name()));
  end
  for (int p = 0; p < NumPairs; p++) begin
    source = 7 * p + SrcMgr;
    read_record(source, rec);
    if (p != pair) begin
      if (rec.status[0]) fail($sformatf("pair %0d manager record holds an error", p));
      continue;
    end
    expect_record(rec, source, ErrMgrResp, SevUncorrected);
    if (!rec.status[0]) begin
      for (int s = 0; s < 30; s++) begin
        logic [31:0] status;
        u_apb.read(rec_reg(s, OffErrStatus), status);
        if (status[0])
          $display("record %0d holds kind %0d (%s)", s, status[8:4], kind_name(status[8:4]));
      end
      continue;
    end
    if (rec.addr != addr)
      fail($sformatf("manager record address 0x%0h, the read is at 0x%0h", rec.addr, addr));
    if (rec.status[1]) fail("manager record shows overflow for one error");
    if (mgr_error_reads.size() > 0 &&
        (stamp_cycle(rec.stamp) < mgr_error_reads[0] ||
         stamp_cycle(rec.stamp) > mgr_error_reads[0] + 16))
      fail($sformatf("manager record stamped at cycle %0d, the error response came at %0d",
                     stamp_cycle(rec.stamp), mgr_error_reads[0]));
  end
  for (int p = 0; p < NumPairs; p++) begin
    if (refs[p].rollbacks != 0) fail($sformatf("pair %0d rolled back", p));
    if (p != pair && nmi_rise[p] != 0) fail($sformatf("nmi_o[%0d] rose", p));
  end
  if (fault_fall != 0) fail("fault_no fell for a manager error");
endtask
