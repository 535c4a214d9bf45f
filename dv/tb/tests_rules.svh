// rules of the manager port, the registers and the core port shapes, at the top level

localparam longint unsigned RulesNoRegion = 64'h10_0000_0000;
localparam longint unsigned RulesDenied = 64'h8a00_0000;
localparam int unsigned RulesDeniedRegion = NumRegions - 1;
localparam int unsigned RulesOffDrainedLo = 'h2c;
localparam int unsigned RulesOffDrainedHi = 'h30;
localparam int unsigned RulesSettle = 3;
localparam int unsigned RulesFollowGap = 32;

typedef struct {
  mgr_id_t         id;
  int unsigned     pair;
  longint unsigned line;
  bit              device;
  longint unsigned offered;
} rules_write_t;

typedef struct {
  mgr_ax_t     ax;
  int unsigned beat;
} rules_burst_t;

bit              rules_watch;
rules_write_t    rules_out          [       $];
rules_burst_t    rules_bursts       [       $];
longint unsigned rules_last_b       [longint unsigned];
longint unsigned rules_last_index   [NumPairs]         [longint unsigned];
int unsigned     rules_reads_out    [NumPairs];
int unsigned     rules_credits      [NumPairs];
bit              rules_aw_offered;
longint unsigned rules_close_follow;
longint unsigned rules_line_writes;
longint unsigned rules_gap_min;
longint unsigned rules_repeats;
longint unsigned rules_refused_b    [NumCores];
longint unsigned rules_refused_r    [NumCores];
longint unsigned rules_main_w       [NumPairs];

initial begin
  rules_watch = 0;
  for (int p = 0; p < NumPairs; p++) rules_credits[p] = DefaultRdCredits;
end

function automatic longint unsigned rules_beat_addr(mgr_ax_t ax, int unsigned beat);
  longint unsigned start, bytes;
  start = longint'(ax.addr) & ~64'hf;
  if (ax.burst == BurstWrap) begin
    bytes = 16 * (longint'(ax.len) + 1);
    return (start & ~(bytes - 1)) | ((start + 16 * beat) & (bytes - 1));
  end
  return start + 16 * beat;
endfunction

// a byte of a pair's window drains once per store: the store it carries is younger than the
// last one drained at that byte
function automatic void rules_byte(int unsigned p, longint unsigned addr, byte unsigned value);
  longint unsigned last;
  longint signed   found;
  if (refs[p] == null || is_io_addr(addr) || is_device(addr) || is_irq_log(addr)) return;
  if (!refs[p].hist.exists(addr)) return;
  last  = rules_last_index[p].exists(addr) ? rules_last_index[p][addr] : 0;
  found = -1;
  for (int k = 0; k < refs[p].hist[addr].size(); k++) begin
    longint unsigned entry, index;
    entry = refs[p].hist[addr][k];
    index = entry >> 8;
    if ((!rules_last_index[p].exists(
            addr
        ) || index > last) && index < refs[p].horizon && (entry & 8'hff) == value) begin
      found = longint'(index);
      break;
    end
  end
  if (found < 0)
    fail($sformatf(
         "pair %0d byte 0x%0h = 0x%02h drained again: no store after position %0d wrote it",
         p,
         addr,
         value,
         last
         ));
  else rules_last_index[p][addr] = longint'(found);
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    rules_out.delete();
    rules_bursts.delete();
    rules_last_b.delete();
    for (int p = 0; p < NumPairs; p++) begin
      rules_last_index[p].delete();
      rules_reads_out[p] = 0;
    end
    rules_aw_offered = 0;
  end else if (rules_watch) begin
    // a write to a line is first offered only after the B of every earlier write to that line
    if (mgr_req.aw_valid && !rules_aw_offered) begin
      longint unsigned line;
      int unsigned pair;
      line = longint'(mgr_req.aw.addr) >> LineOffW;
      pair = int'(mgr_req.aw.id >> MgrTrkW);
      foreach (rules_out[k])
      if (rules_out[k].line == line)
        fail($sformatf(
             "pair %0d write to 0x%0h offered while the %s write of pair %0d to that line (offered at %0d) awaits its B",
             pair,
             mgr_req.aw.addr,
             rules_out[k].device ? "device" : "line",
             rules_out[k].pair,
             rules_out[k].offered
             ));
      if (is_device(longint'(mgr_req.aw.addr)))
        foreach (rules_out[k])
        if (rules_out[k].device && rules_out[k].pair == pair)
          fail($sformatf(
               "pair %0d device write to 0x%0h offered before the B of its device write offered at %0d",
               pair,
               mgr_req.aw.addr,
               rules_out[k].offered
               ));
      if (rules_last_b.exists(line) && cycle - rules_last_b[line] <= RulesFollowGap)
        rules_close_follow++;
      if (rules_last_b.exists(line) && cycle - rules_last_b[line] < rules_gap_min)
        rules_gap_min = cycle - rules_last_b[line];
      if (rules_last_b.exists(line)) rules_repeats++;
    end
    if (mgr_req.aw_valid && mgr_rsp.aw_ready) begin
      rules_write_t entry;
      rules_burst_t burst;
      entry.id = mgr_req.aw.id;
      entry.pair = int'(mgr_req.aw.id >> MgrTrkW);
      entry.line = longint'(mgr_req.aw.addr) >> LineOffW;
      entry.device = is_device(longint'(mgr_req.aw.addr));
      entry.offered = cycle;
      rules_out.push_back(entry);
      burst.ax   = mgr_req.aw;
      burst.beat = 0;
      rules_bursts.push_back(burst);
      if (!entry.device) rules_line_writes++;
      rules_aw_offered = 0;
    end else begin
      rules_aw_offered = mgr_req.aw_valid;
    end

    // write beats, in the order of their bursts
    if (mgr_req.w_valid && mgr_rsp.w_ready) begin
      if (rules_bursts.size() == 0) begin
        fail("manager W beat with no AW accepted before it");
      end else begin
        longint unsigned addr;
        int unsigned pair;
        addr = rules_beat_addr(rules_bursts[0].ax, rules_bursts[0].beat);
        pair = int'(rules_bursts[0].ax.id >> MgrTrkW);
        if (pair < NumPairs)
          for (int b = 0; b < StrbW; b++)
          if (mgr_req.w.strb[b]) rules_byte(pair, addr + b, mgr_req.w.data[8*b+:8]);
        if (mgr_req.w.last) void'(rules_bursts.pop_front());
        else rules_bursts[0].beat++;
      end
    end

    // B frees the oldest write of its id
    if (mgr_rsp.b_valid && mgr_req.b_ready) begin
      int found;
      found = -1;
      foreach (rules_out[k]) if (found < 0 && rules_out[k].id == mgr_rsp.b.id) found = k;
      if (found < 0) begin
        fail($sformatf("manager B for id 0x%0h with no write outstanding", mgr_rsp.b.id));
      end else begin
        rules_last_b[rules_out[found].line] = cycle;
        rules_out.delete(found);
      end
    end

    // reads of a pair stay within its credits
    if (mgr_req.ar_valid && mgr_rsp.ar_ready) begin
      int unsigned pair;
      pair = int'(mgr_req.ar.id >> MgrTrkW);
      if (pair < NumPairs) begin
        rules_reads_out[pair]++;
        if (rules_reads_out[pair] > rules_credits[pair])
          fail($sformatf(
               "pair %0d has %0d manager reads outstanding with %0d credits",
               pair,
               rules_reads_out[pair],
               rules_credits[pair]
               ));
      end
    end
    if (mgr_rsp.r_valid && mgr_req.r_ready && mgr_rsp.r.last) begin
      int unsigned pair;
      pair = int'(mgr_rsp.r.id >> MgrTrkW);
      if (pair < NumPairs && rules_reads_out[pair] > 0) rules_reads_out[pair]--;
    end
  end
end

// refused answers and main-core write beats at the core ports
always @(posedge clk) begin
  for (int c = 0; c < NumCores; c++) begin
    if (!rst_n) rules_refused_r[c] = 0;
    else if (core_rsp[c].r_valid && core_req[c].r_ready && core_rsp[c].r.last &&
             core_rsp[c].r.resp inside {RespSlvErr, RespDecErr})
      rules_refused_r[c]++;
    if (!rst_n) rules_refused_b[c] = 0;
    else if (core_rsp[c].b_valid && core_req[c].b_ready && core_rsp[c].b.resp inside {RespSlvErr, RespDecErr})
      rules_refused_b[c]++;
  end
  for (int p = 0; p < NumPairs; p++)
  if (rst_n && core_req[2*p].w_valid && core_rsp[2*p].w_ready) rules_main_w[p]++;
end

task automatic rules_begin();
  rules_close_follow = 0;
  rules_line_writes = 0;
  rules_gap_min = '1;
  rules_repeats = 0;
  rules_watch = 1;
endtask

// PAIR_DRAINED counts every byte written with its strobe set, and the buffer is empty
task automatic rules_end_checks();
  for (int p = 0; p < NumPairs; p++) begin
    logic [31:0] lo, hi, status;
    if (!pair_on[p]) continue;
    u_apb.read(pair_reg(p, RulesOffDrainedLo), lo);
    u_apb.read(pair_reg(p, RulesOffDrainedHi), hi);
    if ({hi, lo} != u_mem.bytes_pair[p])
      fail($sformatf(
           "pair %0d PAIR_DRAINED reads %0d, the manager port took %0d bytes with their strobes set",
           p,
           {
             hi, lo
           },
           u_mem.bytes_pair[p]
           ));
    u_apb.read(pair_reg(p, OffStatus), status);
    if (status[26:16] != 0 || status[1] || status[2] || !status[0])
      fail($sformatf(
           "pair %0d status 0x%08h at the end, expected enabled with no line, fence or halt",
           p,
           status
           ));
  end
  if (rules_outstanding_lines() != 0)
    fail($sformatf("%0d manager writes still without B at the end", rules_outstanding_lines()));
  $display(
      "%0d line writes, %0d to a line written before, %0d offered within %0d cycles of the B of the previous write to their line (closest %0d)",
      rules_line_writes, rules_repeats, rules_close_follow, RulesFollowGap, rules_gap_min);
endtask

function automatic int unsigned rules_outstanding_lines();
  return rules_out.size();
endfunction

function automatic void rules_expect_no_rollback();
  for (int p = 0; p < NumPairs; p++)
  if (pair_on[p] && (refs[p].rollbacks != 0 || halts_seen[p] != 0))
    fail($sformatf("pair %0d halted %0d times, expected none", p, halts_seen[p]));
endfunction

// manager port order under late and reordered B responses: two writes to one line never
// overlap, every byte drains once, reads stay within credits (+prog, +pairs, +blat, +budget,
// +free_values for programs whose pairs share a word)
task automatic rules_mgr_order_test();
  string prog;
  int unsigned blat, epoch_budget, pairs;
  bit io;
  if (!$value$plusargs("prog=%s", prog)) prog = "sameline";
  if (!$value$plusargs("pairs=%d", pairs) || pairs > NumPairs) pairs = NumPairs;
  if (!$value$plusargs("blat=%d", blat)) blat = 400;
  if (!$value$plusargs("budget=%d", epoch_budget)) epoch_budget = 32;
  io = prog.substr(0, 2) == "io_";
  select_pairs(prog, pairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = epoch_budget;
  bp_pct = 20;
  mgr_lat_max = 8;
  mgr_b_lat_min = blat;
  rules_begin();
  clear_marks();
  if (io) begin
    io_prepare();

    // pairs that share a word see each other's values, which the ISA simulator did not
    if ($test$plusargs("free_values"))
      for (int p = 0; p < NumPairs; p++) if (refs[p] != null) refs[p].io.spike_values = 0;
    io_start();
    io_finish();
  end else begin
    run_programs();
  end
  rules_end_checks();
  rules_expect_no_rollback();
  if (rules_close_follow == 0)
    fail(
        "no line write followed the B of an earlier write to its line closely, so the order was never tested");
endtask

// PAIR_CTRL.enable cleared and set again under traffic: while clear the pair's main core has
// no write beat accepted (and with +limit_held neither core is given a higher limit), the other
// pairs run on, and once set again the pair ends at its own image
task automatic rules_disable_test();
  int unsigned rounds;
  bit limit_held;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
  limit_held = $test$plusargs("limit_held");
  select_pairs("stream", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 512;
  bp_pct = 10;
  rules_begin();
  clear_marks();
  load_programs();
  do_reset(5);
  @(posedge clk);
  configure();
  start_cores();
  repeat (3000) @(posedge clk);
  for (int r = 0; r < rounds && !programs_done(); r++) begin
    int unsigned p, hold;
    longint unsigned writes_before, other_before, limit_bad;
    count_t limit_main, limit_chk;
    logic [31:0] status;
    count_t count_before;
    p = r % NumPairs;
    hold = $urandom_range(1500, 300);
    if (ctrl_in[2*p].retired >= traces[p].n) continue;
    count_before = ctrl_in[2*p].retired;
    other_before = (NumPairs > 1) ? ctrl_in[2*((p+1)%NumPairs)].retired : 0;
    u_apb.write(pair_reg(p, OffCtrl), 32'(p) << 4);
    repeat (RulesSettle) @(posedge clk);
    u_apb.read(pair_reg(p, OffStatus), status);
    if (status[0]) fail($sformatf("pair %0d PAIR_STATUS.enabled still set after the clear", p));
    writes_before = rules_main_w[p];
    limit_bad = 0;
    limit_main = ctrl_out[2*p].limit;
    limit_chk = ctrl_out[2*p+1].limit;
    repeat (hold) begin
      @(posedge clk);
      if (ctrl_out[2*p].limit > limit_main || ctrl_out[2*p+1].limit > limit_chk) limit_bad++;
    end
    if (rules_main_w[p] != writes_before)
      fail($sformatf(
           "disabled pair %0d had %0d main-core write beats accepted",
           p,
           rules_main_w[p] - writes_before
           ));
    if (limit_bad != 0 && limit_held)
      fail($sformatf(
           "disabled pair %0d: the cores saw a raised limit in %0d of %0d cycles",
           p,
           limit_bad,
           hold
           ));
    if (NumPairs > 1 && ctrl_in[2*((p+1)%NumPairs)].retired == other_before &&
        other_before < traces[(p+1)%NumPairs].n)
      fail($sformatf("pair %0d retired nothing while pair %0d was disabled", (p + 1) % NumPairs, p
           ));
    $display("[%0d] pair %0d disabled for %0d cycles at count %0d, now %0d", cycle, p, hold,
             count_before, ctrl_in[2*p].retired);
    u_apb.write(pair_reg(p, OffCtrl), 32'h1 | (32'(p) << 4));
    repeat (RulesSettle) @(posedge clk);
    u_apb.read(pair_reg(p, OffStatus), status);
    if (!status[0]) fail($sformatf("pair %0d PAIR_STATUS.enabled clear after the set", p));
    repeat ($urandom_range(2000, 500)) @(posedge clk);
  end
  wait_done();
  check_memory();
  read_counters();
  rules_end_checks();
  rules_expect_no_rollback();
endtask

// shaped write bursts at the core ports

typedef enum int {
  ShapeFull,
  ShapeToEnd,
  ShapeFromStart,
  ShapeWrap4,
  ShapeWrap2,
  ShapeSparse,
  ShapeNarrow,
  ShapeUnaligned,
  ShapeCross,
  ShapeLong,
  ShapeNarrowBurst,
  ShapeWrap3,
  ShapeWrapUnaligned,
  ShapeFixed,
  ShapeExclusive,
  ShapeAtomic,
  ShapeNoRegion,
  ShapeDenied,
  ShapeCrossFour
} shape_e;

localparam int unsigned ShapeAccepted = 8;
localparam int unsigned ShapeKinds = 19;

// the store's own bytes in a 16-byte beat
function automatic axi_w_t rules_store_beat(rec_t rec);
  axi_w_t beat;
  int unsigned lane;
  lane = int'(rec.addr & 15);
  beat.data = {StrbW{8'h5a}};
  beat.strb = '0;
  beat.last = 1'b0;
  for (int b = 0; b < (1 << rec.size); b++) begin
    beat.data[8*(lane+b)+:8] = rec.data[8*b+:8];
    beat.strb[lane+b] = 1'b1;
  end
  return beat;
endfunction

function automatic axi_w_t rules_filler(bit strobes);
  axi_w_t beat;
  beat.data = {StrbW{8'he7}};
  beat.strb = strobes ? '1 : '0;
  beat.last = 1'b0;
  return beat;
endfunction

// a burst for the store at index: accepted shapes write exactly the store's bytes, refused ones
// carry a foreign value with every strobe set and come ahead of the store
function automatic shaped_write_t rules_shape(shape_e kind, longint unsigned index, rec_t rec);
  shaped_write_t   shape;
  longint unsigned line;
  int unsigned beat, start;
  line = rec.addr & ~64'h3f;
  beat = int'((rec.addr >> 4) & 3);
  shape.index = index;
  shape.replace = int'(kind) < ShapeAccepted;
  shape.resp = shape.replace ? RespOkay : RespSlvErr;
  shape.aw = '0;
  shape.aw.addr = addr_t'(line);
  shape.aw.size = 3'd4;
  shape.aw.burst = BurstIncr;
  shape.aw.cache = 4'b0011;
  shape.beats = 1;
  for (int b = 0; b < ShapeBeats; b++) shape.w[b] = rules_filler(!shape.replace);
  case (kind)
    ShapeFull: begin
      shape.beats   = 4;
      shape.w[beat] = rules_store_beat(rec);
    end
    ShapeToEnd: begin
      shape.aw.addr = addr_t'(line + 16 * beat);
      shape.beats = 4 - beat;
      shape.w[0] = rules_store_beat(rec);
    end
    ShapeFromStart: begin
      shape.beats   = beat + 1;
      shape.w[beat] = rules_store_beat(rec);
    end
    ShapeWrap4: begin
      start = (beat + 1) % 4;
      shape.aw.addr = addr_t'(line + 16 * start);
      shape.aw.burst = BurstWrap;
      shape.beats = 4;
      shape.w[3] = rules_store_beat(rec);
    end
    ShapeWrap2: begin
      start = beat ^ 1;
      shape.aw.addr = addr_t'(line + 16 * start);
      shape.aw.burst = BurstWrap;
      shape.beats = 2;
      shape.w[1] = rules_store_beat(rec);
    end
    ShapeSparse: begin
      shape.aw.addr = addr_t'(rec.addr & ~64'hf);
      shape.w[0] = rules_store_beat(rec);
    end
    ShapeNarrow: begin
      shape.aw.addr = addr_t'(rec.addr);
      shape.aw.size = 3'd3;
      shape.w[0] = rules_store_beat(rec);
    end
    ShapeUnaligned: begin
      // an unaligned first beat of an incr burst, the store's beat first
      shape.aw.addr = addr_t'(rec.addr);
      shape.beats = (beat < 3) ? 2 : 1;
      shape.w[0] = rules_store_beat(rec);
    end
    ShapeCross: begin
      shape.aw.addr = addr_t'(line + 48);
      shape.beats   = 2;
    end
    ShapeLong:   shape.beats = 5;
    ShapeNarrowBurst: begin
      shape.aw.size = 3'd3;
      shape.beats   = 2;
    end
    ShapeWrap3: begin
      shape.aw.burst = BurstWrap;
      shape.beats = 3;
    end
    ShapeWrapUnaligned: begin
      shape.aw.addr = addr_t'(line + 4);
      shape.aw.burst = BurstWrap;
      shape.beats = 2;
    end
    ShapeFixed:  shape.aw.burst = BurstFixed;
    ShapeExclusive: begin
      shape.aw.lock = 1'b1;
      shape.beats   = 2;
    end
    ShapeAtomic: begin
      shape.aw.user = AtopW'(6'b010000);
      shape.aw.size = 3'd3;
      shape.beats   = 2;
    end
    ShapeNoRegion: begin
      shape.aw.addr = addr_t'(RulesNoRegion + (rec.addr & 64'hfff0));
      shape.resp = RespDecErr;
    end
    ShapeDenied: shape.aw.addr = addr_t'(RulesDenied + (rec.addr & 64'hff0));
    default: begin
      shape.aw.addr = addr_t'(line + 16);
      shape.beats   = 4;
    end
  endcase
  shape.aw.len = 8'(shape.beats - 1);
  shape.w[shape.beats-1].last = 1'b1;
  return shape;
endfunction

function automatic err_kind_e rules_shape_error(shape_e kind);
  if (kind == ShapeNoRegion) return ErrDecode;
  if (kind == ShapeDenied) return ErrFirewall;
  return ErrBurst;
endfunction

// every shape at stores spread over the program (+prog, +every, +points upsets, +exclusive adds
// the exclusive burst): accepted shapes leave memory
// as the ISA simulator did, refused ones are answered SLVERR or DECERR on both cores, enter
// nothing and write a record, and no pair rolls back
task automatic rules_burst_test();
  string prog;
  int unsigned every;
  int unsigned refused[NumPairs];
  shape_e first_refused[NumPairs];
  longint unsigned first_addr[NumPairs];
  bit exclusive;
  int unsigned points;
  if (!$value$plusargs("prog=%s", prog)) prog = "basic";
  if (!$value$plusargs("every=%d", every)) every = 7;
  exclusive = $test$plusargs("exclusive");
  if (!$value$plusargs("points=%d", points)) points = 0;
  select_pairs(prog, NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 256;
  bp_pct = 20;
  load_programs();
  for (int p = 0; p < NumPairs; p++) begin
    int unsigned stores, next_kind;
    stores = 0;
    next_kind = p;
    refused[p] = 0;
    for (int unsigned i = 0; i < traces[p].n; i++) begin
      rec_t   rec;
      shape_e kind;
      rec = traces[p].recs[i];
      if (rec.kind != KindStore || is_device(rec.addr) || is_irq_log(rec.addr)) continue;
      stores++;
      if (stores % every != 0) continue;
      kind = shape_e'(next_kind % ShapeKinds);
      next_kind++;
      if (kind == ShapeExclusive && !exclusive) begin
        kind = shape_e'(next_kind % ShapeKinds);
        next_kind++;
      end

      // a narrow unaligned beat needs a store below 8 bytes off an 8-byte boundary
      if (kind == ShapeNarrow && (rec.addr & 7) == 0) kind = ShapeSparse;
      if (int'(kind) >= ShapeAccepted) begin
        if (refused[p] == 0) begin
          first_refused[p] = kind;
          first_addr[p] = longint'(rules_shape(kind, i, rec).aw.addr);
        end
        refused[p]++;
        shaped_writes[p].push_back(rules_shape(kind, i, rec));
        $display("pair %0d store %0d at 0x%0h: refused %s", p, i, rec.addr, kind.name());
        kind = shape_e'((next_kind + 3) % ShapeAccepted);
        if (kind == ShapeNarrow && (rec.addr & 7) == 0) kind = ShapeSparse;
      end
      shaped_writes[p].push_back(rules_shape(kind, i, rec));
    end
    $display("pair %0d: %0d shaped writes, %0d of them refused, over %0d stores", p,
             shaped_writes[p].size(), refused[p], stores);
    if (refused[p] == 0 || shaped_writes[p].size() == refused[p])
      fail($sformatf("test setup: pair %0d program has too few stores", p));
  end
  rules_begin();
  clear_marks();
  do_reset(5);
  @(posedge clk);
  configure();
  io_region_write(RulesDeniedRegion, RulesDenied, RulesDenied + 64'hfff, 16'h0, 3'b001);
  for (int p = 0; p < NumPairs; p++) set_ras_policy(p, 1'b0, 16'hffff, 16'hffff);
  start_cores();
  if (points > 0) inject_faults(points);
  wait_done();
  check_memory();
  read_counters();
  rules_end_checks();
  if (points == 0) rules_expect_no_rollback();
  for (int p = 0; p < NumPairs; p++) begin
    ras_rec_t rec;
    for (int c = 2 * p; c < 2 * p + 2; c++)
    if (rules_refused_b[c] != refused[p] && (points == 0 || rules_refused_b[c] < refused[p]))
      fail($sformatf(
           "core %0d got %0d refusals, %0d refused writes were presented",
           c,
           rules_refused_b[c],
           refused[p]
           ));
    read_record(7 * p + SrcFirewall, rec);
    expect_record(rec, 7 * p + SrcFirewall, rules_shape_error(first_refused[p]), SevUncorrected);
    if (rec.addr != first_addr[p])
      fail($sformatf(
           "pair %0d record address 0x%0h, the first refused write was at 0x%0h (%s)",
           p,
           rec.addr,
           first_addr[p],
           first_refused[p].name()
           ));
    if (!rec.status[1])
      fail($sformatf("pair %0d record took %0d refusals without overflow", p, 2 * refused[p]));
  end
endtask

// escalation of an uncorrected error (a forced mismatch), +phase picks the rule: later errors
// of the pair do not restart it and another pair's acknowledge does not stop it (later), a
// delay written while counting applies to the time already counted (change), delays of 0
// take effect with the step before them (zero)
task automatic rules_escalation_test();
  string phase;
  int unsigned pair, other;
  ras_rec_t rec;
  bit done;
  longint unsigned t1, written;
  pair  = first_pair_arg();
  other = (pair + 1) % NumPairs;
  if (!$value$plusargs("phase=%s", phase)) phase = "later";
  select_pairs("stream", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 512;
  start_run();
  if (phase == "zero") set_ras_policy(pair, 1'b0, 0, 0);
  else if (phase == "change") set_ras_policy(pair, 1'b0, 2000, 2000);
  else set_ras_policy(pair, 1'b0, 600, 16'hffff);
  clear_marks();
  start_cores();
  repeat (3000) @(posedge clk);

  inject(InjMismatch, pair, 1'b0, 1'b0, 0);
  wait_record(7 * pair + SrcMismatch, 2000, rec);
  expect_record(rec, 7 * pair + SrcMismatch, ErrForced, SevUncorrected);
  t1 = stamp_cycle(rec.stamp);
  $display("[%0d] forced mismatch of pair %0d reported at cycle %0d", cycle, pair, t1);

  if (phase == "zero") begin
    while (cycle < t1 + 8) @(posedge clk);
    if (nmi_rise[pair] != t1 + RasOutputDelay || fault_fall != t1 + RasOutputDelay)
      fail($sformatf(
           "delays of 0: NMI at %0d and fault_n at %0d after the report, both expected at %0d",
           longint'(nmi_rise[pair]) - longint'(t1),
           longint'(fault_fall) - longint'(t1),
           RasOutputDelay
           ));
  end else if (phase == "change") begin
    while (cycle < t1 + 400) @(posedge clk);
    if (nmi_rise[pair] != 0) fail("NMI before nmi_delay of 2000 ran out");
    u_apb.write(RegRasEscal, (32'd50 << 16) | 32'd100);
    written = cycle;
    while (cycle < written + 8) @(posedge clk);
    if (nmi_rise[pair] == 0 || nmi_rise[pair] + 4 < written || nmi_rise[pair] > written + 4)
      fail($sformatf(
           "nmi_delay lowered to 100 after %0d cycles counted: NMI at %0d, the write ended at %0d",
           written - t1,
           nmi_rise[pair],
           written
           ));
    while (cycle < nmi_rise[pair] + 100) @(posedge clk);
    if (fault_fall != nmi_rise[pair] + 50)
      fail($sformatf(
           "fault_n %0d cycles after NMI, fault_delay 50",
           longint'(fault_fall) - longint'(nmi_rise[pair])
           ));
  end else begin
    // a second error of the pair while its escalation counts, and an acknowledge of another pair
    wait_injected(2000, done);
    repeat (200) @(posedge clk);
    inject(InjMismatch, pair, 1'b0, 1'b0, 0);
    wait_injected(2000, done);
    if (NumPairs > 1) u_apb.write(RegRasAck, 32'(1) << other);
    while (halts_seen[pair] < 2 && cycle < t1 + 550) @(posedge clk);
    if (halts_seen[pair] < 2) fail("test setup: the second forced mismatch did not roll back");
    while (cycle < t1 + 700) @(posedge clk);
    if (nmi_rise[pair] != t1 + RasOutputDelay + 600)
      fail($sformatf(
           "NMI %0d cycles after the first report, expected %0d + nmi_delay 600 (0 is none)",
           longint'(nmi_rise[pair]) - longint'(t1),
           RasOutputDelay
           ));
  end
  u_apb.write(RegRasAck, 32'(1) << pair);
  wait_done();
  check_memory();
  read_counters();
endtask

// restore timing of every halt, counted from the halt: the halt comes one cycle after
// detection, so the first restore word is due by 14 cycles after it, the last by 93 and the
// restart by 99, with 80 words or none
localparam int unsigned RulesFirstRestore = 14;
localparam int unsigned RulesLastRestore = 93;
localparam int unsigned RulesRestart = 99;

longint unsigned rules_halt_at      [NumPairs];
longint unsigned rules_restore_first[NumCores];
longint unsigned rules_restore_last [NumCores];
int unsigned     rules_restore_words[NumCores];
int unsigned     rules_halts_timed  [NumPairs];

always @(posedge clk) begin
  for (int p = 0; p < NumPairs; p++) begin
    if (!rst_n || !rules_watch) begin
      rules_halt_at[p] = 0;
      continue;
    end
    if (ctrl_out[2*p].halt && rules_halt_at[p] == 0) begin
      rules_halt_at[p] = cycle;
      for (int c = 2 * p; c < 2 * p + 2; c++) begin
        rules_restore_first[c] = 0;
        rules_restore_last[c]  = 0;
        rules_restore_words[c] = 0;
      end
    end
    if (rules_halt_at[p] == 0) continue;
    for (int c = 2 * p; c < 2 * p + 2; c++) begin
      if (ctrl_out[c].restore_valid) begin
        if (rules_restore_words[c] == 0) rules_restore_first[c] = cycle;
        rules_restore_last[c] = cycle;
        rules_restore_words[c]++;
      end
    end
    if (ctrl_out[2*p].restart || ctrl_out[2*p+1].restart) begin
      longint unsigned h;
      h = rules_halt_at[p];
      rules_halts_timed[p]++;
      if (!(ctrl_out[2*p].restart && ctrl_out[2*p+1].restart))
        fail($sformatf("pair %0d restart pulse reached one core only", p));
      if (cycle > h + RulesRestart)
        fail($sformatf("pair %0d restart %0d cycles after the halt", p, cycle - h));
      for (int c = 2 * p; c < 2 * p + 2; c++) begin
        if (rules_restore_words[c] != 0 && rules_restore_words[c] != CkptWords)
          fail($sformatf("core %0d got %0d restore words", c, rules_restore_words[c]));
        if (rules_restore_words[c] != rules_restore_words[2*p])
          fail($sformatf(
               "pair %0d cores got %0d and %0d restore words",
               p,
               rules_restore_words[2*p],
               rules_restore_words[2*p+1]
               ));
        if (rules_restore_words[c] != 0 && rules_restore_first[c] > h + RulesFirstRestore)
          fail(
              $sformatf(
              "core %0d first restore word %0d cycles after the halt", c, rules_restore_first[c] - h
              ));
        if (rules_restore_words[c] != 0 && rules_restore_last[c] > h + RulesLastRestore)
          fail($sformatf(
               "core %0d last restore word %0d cycles after the halt", c, rules_restore_last[c] - h
               ));
      end
      rules_halt_at[p] = 0;
    end
  end
end

// upsets while committed copies of the same lines wait for late B responses: no byte of a
// discarded epoch drains, every committed byte drains once and in order, and every restore
// keeps the timing table (+prog, +points, +blat)
task automatic rules_upset_order_test();
  string prog;
  int unsigned points, blat;
  if (!$value$plusargs("prog=%s", prog)) prog = "sameline";
  if (!$value$plusargs("points=%d", points)) points = 20;
  if (!$value$plusargs("blat=%d", blat)) blat = 400;
  select_pairs(prog, NumPairs);
  for (int p = 0; p < NumPairs; p++) begin
    budget[p] = 64;
    rules_halts_timed[p] = 0;
  end
  bp_pct = 20;
  mgr_lat_max = 8;
  mgr_b_lat_min = blat;
  rules_begin();
  clear_marks();
  load_programs();
  do_reset(5);
  @(posedge clk);
  configure();
  for (int p = 0; p < NumPairs; p++) set_ras_policy(p, 1'b0, 16'hffff, 16'hffff);
  start_cores();
  inject_faults(points);
  wait_done();
  check_memory();
  read_counters();
  rules_end_checks();
  for (int p = 0; p < NumPairs; p++) begin
    $display("pair %0d: %0d restores timed", p, rules_halts_timed[p]);
    if (rules_halts_timed[p] != halts_seen[p])
      fail($sformatf(
           "pair %0d halted %0d times and restarted %0d times",
           p,
           halts_seen[p],
           rules_halts_timed[p]
           ));
  end
endtask

// register access rules: refused writes change nothing, byte strobes, reserved bits and the
// fields that ignore part of a write
task automatic rules_expect_reg(logic [ApbAddrW-1:0] addr, logic [31:0] want, string what);
  logic [31:0] value;
  u_apb.read(addr, value);
  if (value != want)
    fail($sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr, value, want));
endtask

task automatic rules_refused_write(logic [ApbAddrW-1:0] addr, logic [ApbAddrW-1:0] check,
                                   logic [31:0] data, string what);
  logic [31:0] previous;
  u_apb.read(check, previous);
  u_apb.write(addr, data, 1'b1);
  rules_expect_reg(check, previous, {what, " after a refused write"});
endtask

task automatic rules_regs_test();
  logic [31:0] value, rdata;
  bit err;
  logic [ApbAddrW-1:0] ras_rec0, route_last, line_limit, borrow, budget_reg, headroom;
  ras_rec0 = RegRasWindow;
  route_last = RegIrqRoutes + ApbAddrW'(4 * (NumIrqs - 1));
  line_limit = pair_reg(0, 'h10);
  borrow = pair_reg(0, OffBorrow);
  budget_reg = pair_reg(0, OffBudget);
  headroom = pair_reg(0, OffPairHeadroom);
  rules_begin();
  do_reset(5);
  repeat (2) @(posedge clk);

  // read-only registers
  rules_refused_write(RegId, RegId, 32'h1234_5678, "ID");
  rules_refused_write(16'h004, 16'h004, 32'hffff_ffff, "CONFIG");
  rules_refused_write(pair_reg(0, OffStatus), pair_reg(0, OffStatus), 32'hffff_ffff, "PAIR_STATUS");
  rules_refused_write(pair_reg(0, OffCommits), pair_reg(0, OffCommits), 32'h5, "PAIR_COMMITS");
  rules_refused_write(pair_reg(0, RulesOffDrainedLo), pair_reg(0, RulesOffDrainedLo), 32'h5,
                      "PAIR_DRAINED_LO");
  rules_refused_write(ras_rec0 + OffErrAddrLo, ras_rec0 + OffErrAddrLo, 32'h40, "ERR_ADDR_LO");
  rules_refused_write(RegRasStatus, RegRasStatus, 32'h1ff, "RAS_STATUS");

  // misaligned, outside the map, the RAS hole
  rules_refused_write(budget_reg + 2, budget_reg, 32'h0000_0100, "PAIR_BUDGET (misaligned)");
  u_apb.read(budget_reg + 1, value, 1'b1);
  u_apb.write(16'h1000, 32'h1, 1'b1);
  u_apb.read(16'h1000, value, 1'b1);
  u_apb.write(16'hffd0, 32'h1, 1'b1);
  for (int a = 'h3d0; a < 'h400; a += 'h10) begin
    u_apb.read(RegRasWindow + ApbAddrW'(a), value, 1'b1);
    u_apb.write(RegRasWindow + ApbAddrW'(a), 32'hffff_ffff, 1'b1);
  end

  // a pair field beyond the build
  if (NumPairs < 4) begin
    rules_refused_write(route_last, route_last, 32'h0000_0101 | (32'(NumPairs) << 8),
                        "IRQ_ROUTE (pair beyond the build)");
    rules_refused_write(RegErrInject, RegErrInject, 32'h61 | (32'(NumPairs) << 8),
                        "ERR_INJECT (pair beyond the build)");
    rules_refused_write(pair_reg(NumPairs, OffBudget), budget_reg, 32'h40,
                        "pair registers beyond the build");
  end

  // byte strobes
  u_apb.write(budget_reg, 32'h00ab_cdef);
  u_apb.pstrb_next = 4'b0010;
  u_apb.write(budget_reg, 32'h0012_3456);
  rules_expect_reg(budget_reg, 32'h00ab_34ef, "PAIR_BUDGET after a write of byte 1");
  u_apb.pstrb_next = 4'b1100;
  u_apb.write(budget_reg, 32'hff77_0000);
  rules_expect_reg(budget_reg, 32'h0077_34ef, "PAIR_BUDGET after a write of bytes 2 and 3");
  u_apb.pstrb_next = 4'b0000;
  u_apb.write(headroom, 32'h0000_0003);
  rules_expect_reg(headroom, 32'd24, "PAIR_HEADROOM after a write with no strobe");
  u_apb.write(ras_rec0 + OffErrCount, 32'h0007_0003);
  u_apb.pstrb_next = 4'b0100;
  u_apb.write(ras_rec0 + OffErrCount, 32'h0009_0009);
  rules_expect_reg(ras_rec0 + OffErrCount, 32'h0009_0003, "ERR_COUNT after a write of byte 2");

  // reserved bits, W1P and fields that ignore writes
  u_apb.write(route_last, 32'hffff_fcff | (32'(NumPairs - 1) << 8));
  rules_expect_reg(route_last, 32'h1 | (32'(NumPairs - 1) << 8), "IRQ_ROUTE reserved bits");
  u_apb.write(pair_reg(0, OffCtrl), 32'hffff_ff0c);
  rules_expect_reg(pair_reg(0, OffCtrl), 32'h0000_0000, "PAIR_CTRL reserved bits, domain 0");
  u_apb.write(line_limit, 32'hffff_ffff);
  rules_expect_reg(line_limit, NumPairs > 1 ? 32'h7ff : 32'h1ff, "PAIR_LINE_LIMIT");
  u_apb.write(borrow, 32'hffff_ffff);
  rules_expect_reg(borrow, NumPairs > 1 ? 32'h1_07ff : 32'h1_01ff, "PAIR_BORROW");
  u_apb.write(ras_rec0 + OffErrStatus, 32'hffff_ffff);
  rules_expect_reg(ras_rec0 + OffErrStatus, 32'h0, "ERR_STATUS of an empty record");
  u_apb.write(ras_rec0 + OffErrBucket, 32'hffff_ffff);
  rules_expect_reg(ras_rec0 + OffErrBucket, 32'hffff_0000, "ERR_BUCKET with level written");
  u_apb.write(RegRasAck, 32'hffff_ffff);
  rules_expect_reg(RegRasAck, 32'h0, "RAS_ACK");
  u_apb.write(RegLock, 32'h0);
  rules_expect_reg(RegLock, 32'h0, "LOCK after a write of 0");
endtask

// interrupt inputs: a routing write after the edge neither moves nor cancels the pending
// interrupt, a second edge while pending is merged, a held level is one edge, and a pair
// that is disabled keeps its pending interrupt and takes it once enabled again
int unsigned rules_irq_taken[NumPairs][NumIrqs];

always @(posedge clk)
  for (int p = 0; p < NumPairs; p++)
    if (!rst_n) for (int i = 0; i < NumIrqs; i++) rules_irq_taken[p][i] = 0;
    else if (ctrl_out[2*p].irq_valid && !ctrl_out[2*p].restart)
      rules_irq_taken[p][ctrl_out[2*p].irq_id]++;

task automatic rules_expect_taken(int unsigned p, int unsigned id, int unsigned times, string why);
  if (rules_irq_taken[p][id] != times)
    fail($sformatf(
         "pair %0d took input %0d %0d times, expected %0d (%s)",
         p,
         id,
         rules_irq_taken[p][id],
         times,
         why
         ));
endtask

task automatic rules_irq_inputs_test();
  int unsigned p, q, moved, merged, level, held, merged_times;
  logic [31:0] status;
  p = first_pair_arg();
  q = (p + 1) % NumPairs;
  moved = p + NumPairs * 2;
  merged = p + NumPairs * 3;
  level = p + NumPairs * 4;
  held = p + NumPairs * 5;
  select_pairs("irq_traffic", NumPairs);
  for (int k = 0; k < NumPairs; k++) budget[k] = 512;
  io_prepare();
  irq_prepare();
  io_start();
  irq_configure_all();
  repeat (2000) @(posedge clk);

  // the route changes right after the edge
  irq_raise(moved);
  u_apb.write(RegIrqRoute + ApbAddrW'(4 * moved), NumPairs > 1 ? 32'h1 | (32'(q) << 8) : 32'h0);
  repeat (3000) @(posedge clk);
  rules_expect_taken(p, moved, 1, "routing written after the edge");
  if (NumPairs > 1) rules_expect_taken(q, moved, 0, "routing written after the edge");
  u_apb.write(RegIrqRoute + ApbAddrW'(4 * moved), 32'h1 | (32'(p) << 8));

  // two edges four cycles apart
  refs[p].irq.raised(merged);
  irq[merged] <= 1'b1;
  repeat (2) @(posedge clk);
  irq[merged] <= 1'b0;
  repeat (2) @(posedge clk);
  merged_times = 1;
  if (rules_irq_taken[p][merged] != 0) begin
    refs[p].irq.raised(merged);
    merged_times = 2;
  end
  irq[merged] <= 1'b1;
  repeat (2) @(posedge clk);
  irq[merged] <= 1'b0;
  repeat (3000) @(posedge clk);
  rules_expect_taken(p, merged, merged_times, "second edge while pending");

  // a level held high
  refs[p].irq.raised(level);
  irq[level] <= 1'b1;
  repeat (3000) @(posedge clk);
  irq[level] <= 1'b0;
  repeat (100) @(posedge clk);
  rules_expect_taken(p, level, 1, "level held for 3000 cycles");

  // an edge for a disabled pair
  u_apb.write(pair_reg(p, OffCtrl), 32'(p) << 4);
  repeat (RulesSettle) @(posedge clk);
  irq_raise(held);
  repeat (1500) @(posedge clk);
  rules_expect_taken(p, held, 0, "pair disabled");
  u_apb.read(pair_reg(p, OffStatus), status);
  if (status[0]) fail($sformatf("pair %0d status 0x%08h, expected disabled", p, status));
  u_apb.write(pair_reg(p, OffCtrl), 32'h1 | (32'(p) << 4));
  repeat (3000) @(posedge clk);
  rules_expect_taken(p, held, 1, "pair enabled again");

  // two edges in one cycle, the lower input first
  begin
    int unsigned low, high, first_low, first_high;
    logic [NumIrqs-1:0] edges;
    low  = p + NumPairs * 6;
    high = p + NumPairs * 9;
    refs[p].irq.raised(low);
    refs[p].irq.raised(high);
    edges = '0;
    edges[low] = 1'b1;
    edges[high] = 1'b1;
    irq <= irq | edges;
    repeat (2) @(posedge clk);
    irq <= '0;
    repeat (4000) @(posedge clk);
    rules_expect_taken(p, low, 1, "two edges in one cycle");
    rules_expect_taken(p, high, 1, "two edges in one cycle");
    first_low  = 0;
    first_high = 0;
    foreach (refs[p].irq.log_id[k]) begin
      if (refs[p].irq.log_id[k] == low) first_low = k + 1;
      if (refs[p].irq.log_id[k] == high) first_high = k + 1;
    end
    if (first_low == 0 || first_high == 0 || first_low > first_high)
      fail($sformatf(
           "pair %0d delivered input %0d as number %0d and input %0d as number %0d",
           p,
           low,
           first_low,
           high,
           first_high
           ));
  end

  io_finish();
  irq_finish(1);
endtask

// the manager holds one channel at a time for 1.5 stall timeouts while every pair runs loads,
// stores, device accesses and atomics: a request that waits for the manager is no compare
// stall, so no pair halts, and every image, order and count holds (+prog)
task automatic rules_mgr_stall_test();
  string prog;
  string channels[5];
  int unsigned hold, waited;
  channels = '{"aw", "w", "b", "ar", "r"};
  if (!$value$plusargs("prog=%s", prog)) prog = "irq_traffic";
  hold = DefaultStallTimeout + DefaultStallTimeout / 2;
  select_pairs(prog, NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 256;
  rules_begin();
  clear_marks();
  io_prepare();
  if (!$test$plusargs("max_cycles=")) max_cycles = 400000;
  io_start();
  repeat (1000) @(posedge clk);
  foreach (channels[k]) begin
    $display("[%0d] manager holds %s for %0d cycles", cycle, channels[k], hold);
    case (k)
      0: mgr_hold_aw = 1;
      1: mgr_hold_w = 1;
      2: mgr_hold_b = 1;
      3: mgr_hold_reads = 1;
      default: mgr_hold_r = 1;
    endcase
    waited = 0;
    repeat (hold) begin
      @(posedge clk);
      case (k)
        0: waited += mgr_req.aw_valid;
        1: waited += mgr_req.w_valid;
        2: waited += u_mem.writes_out != 0;
        3: waited += mgr_req.ar_valid;
        default: waited += u_mem.reads_out != 0;
      endcase
    end
    $display("[%0d] %s waited in %0d of %0d cycles", cycle, channels[k], waited, hold);
    if (waited < hold / 2)
      fail($sformatf(
           "test setup: %s waited in only %0d of the %0d held cycles", channels[k], waited, hold));
    mgr_hold_aw = 0;
    mgr_hold_w = 0;
    mgr_hold_b = 0;
    mgr_hold_reads = 0;
    mgr_hold_r = 0;
    repeat (1500) @(posedge clk);
  end
  io_finish();
  rules_end_checks();
  rules_expect_no_rollback();
endtask

// core port answers: reads and writes answered in the order they were accepted with their own
// ids and beat counts, at most 64 R beats owed to a main core, and the checker given exactly
// the R beats and B responses of its main core, in order; answers while halted are not looked at
typedef struct {
  core_id_t    id;
  int unsigned beats;
} rules_read_t;

rules_read_t rules_core_reads  [NumCores] [$];
core_id_t    rules_core_writes [NumCores] [$];
core_id_t    rules_core_atomics[NumCores] [$];
core_r_t     rules_main_r      [NumPairs] [$];
core_b_t     rules_main_b      [NumPairs] [$];
int unsigned rules_owed_beats  [NumCores];

always @(posedge clk) begin
  for (int c = 0; c < NumCores; c++) begin
    int unsigned p;
    p = c / 2;
    if (!rst_n || !rules_watch || ctrl_out[c].halt) begin
      rules_core_reads[c].delete();
      rules_core_writes[c].delete();
      rules_core_atomics[c].delete();
      rules_owed_beats[c] = 0;
      if (c % 2 == 0) begin
        rules_main_r[p].delete();
        rules_main_b[p].delete();
      end
      continue;
    end
    if (core_req[c].ar_valid && core_rsp[c].ar_ready) begin
      rules_read_t entry;
      entry.id = core_req[c].ar.id;
      entry.beats = int'(core_req[c].ar.len) + 1;
      rules_core_reads[c].push_back(entry);
      rules_owed_beats[c] += entry.beats;
      if (c % 2 == 0 && rules_owed_beats[c] > 64)
        fail($sformatf("core %0d read accepted with %0d R beats owed", c, rules_owed_beats[c]));
    end
    if (core_req[c].aw_valid && core_rsp[c].aw_ready) begin
      rules_core_writes[c].push_back(core_req[c].aw.id);

      // AtomicLoad, AtomicSwap and AtomicCompare also answer one R beat with the id of the AW
      if (core_req[c].aw.user[5:4] == 2'b10 || core_req[c].aw.user[5:1] == 5'b11000)
        rules_core_atomics[c].push_back(core_req[c].aw.id);
    end
    if (core_rsp[c].r_valid && core_req[c].r_ready) begin
      if (rules_core_atomics[c].size() > 0 && core_rsp[c].r.id == rules_core_atomics[c][0] &&
          (rules_core_reads[c].size() == 0 || rules_core_reads[c][0].id != core_rsp[c].r.id)) begin
        void'(rules_core_atomics[c].pop_front());
        if (!core_rsp[c].r.last)
          fail($sformatf("core %0d atomic R beat of id %0d without last", c, core_rsp[c].r.id));
      end else if (rules_core_reads[c].size() == 0) begin
        fail($sformatf("core %0d R beat id %0d with no read owed", c, core_rsp[c].r.id));
      end else begin
        if (core_rsp[c].r.id != rules_core_reads[c][0].id)
          fail($sformatf(
               "core %0d R beat id %0d, the oldest read owed has id %0d",
               c,
               core_rsp[c].r.id,
               rules_core_reads[c][0].id
               ));
        rules_core_reads[c][0].beats--;
        if (rules_owed_beats[c] > 0) rules_owed_beats[c]--;
        if (core_rsp[c].r.last != (rules_core_reads[c][0].beats == 0))
          fail($sformatf(
               "core %0d R beat of id %0d has last %0b with %0d beats to come",
               c,
               core_rsp[c].r.id,
               core_rsp[c].r.last,
               rules_core_reads[c][0].beats
               ));
        if (rules_core_reads[c][0].beats == 0 || core_rsp[c].r.last)
          void'(rules_core_reads[c].pop_front());
      end
      if (c % 2 == 0) begin
        rules_main_r[p].push_back(core_rsp[c].r);
      end else if (rules_main_r[p].size() == 0) begin
        fail($sformatf("checker %0d got an R beat its main core has not got", c));
      end else begin
        core_r_t main_r;
        main_r = rules_main_r[p].pop_front();
        if (core_rsp[c].r != main_r)
          fail($sformatf(
               "checker %0d R beat id %0d %s last %0b data 0x%0h, its main core got id %0d %s last %0b data 0x%0h",
               c,
               core_rsp[c].r.id,
               core_rsp[c].r.resp.name(),
               core_rsp[c].r.last,
               core_rsp[c].r.data,
               main_r.id,
               main_r.resp.name(),
               main_r.last,
               main_r.data
               ));
      end
    end
    if (core_rsp[c].b_valid && core_req[c].b_ready) begin
      if (rules_core_writes[c].size() == 0) begin
        fail($sformatf("core %0d B id %0d with no write owed", c, core_rsp[c].b.id));
      end else begin
        core_id_t oldest;
        oldest = rules_core_writes[c].pop_front();
        if (core_rsp[c].b.id != oldest)
          fail($sformatf(
               "core %0d B id %0d, the oldest write owed has id %0d", c, core_rsp[c].b.id, oldest));
      end
      if (c % 2 == 0) begin
        rules_main_b[p].push_back(core_rsp[c].b);
      end else if (rules_main_b[p].size() == 0) begin
        fail($sformatf("checker %0d got a B its main core has not got", c));
      end else begin
        core_b_t main_b;
        main_b = rules_main_b[p].pop_front();
        if (core_rsp[c].b != main_b)
          fail($sformatf(
               "checker %0d B id %0d %s, its main core got id %0d %s",
               c,
               core_rsp[c].b.id,
               core_rsp[c].b.resp.name(),
               main_b.id,
               main_b.resp.name()
               ));
      end
    end
  end
end

// quota without borrowing: late B responses keep lines held while every pair streams stores,
// one pair with a pool limit above its reservation; no pair holds more than the larger of its
// reservation and PAIR_LINE_LIMIT, and the active reservations counted in full never take
// the buffer past its size (+limit)
task automatic rules_quota_test();
  int unsigned limit, most[NumPairs], cap[NumPairs];
  if (!$value$plusargs("limit=%d", limit)) limit = NumPairs > 1 ? 384 : 200;
  select_pairs("stream", NumPairs);
  for (int p = 0; p < NumPairs; p++) begin
    budget[p] = 4096;
    line_limit_of[p] = p == 0 ? limit : 0;
    cap[p] = (p == 0 && limit > ResvLines) ? limit : ResvLines;
    most[p] = 0;
  end
  bp_pct = 10;
  mgr_b_lat_min = 300;
  rules_begin();
  clear_marks();
  load_programs();
  do_reset(5);
  @(posedge clk);
  configure();
  start_cores();
  while (!programs_done()) begin
    int unsigned held, counted;
    counted = 0;
    for (int p = 0; p < NumPairs; p++) begin
      logic [31:0] status;
      u_apb.read(pair_reg(p, OffStatus), status);
      held = status[26:16];
      if (held > most[p]) most[p] = held;
      if (held > cap[p])
        fail($sformatf("pair %0d holds %0d lines, its cap is %0d", p, held, cap[p]));
      counted += held > ResvLines ? held : ResvLines;
    end
    if (counted > NumLines)
      fail($sformatf(
           "%0d lines held with every reservation counted in full, the buffer has %0d",
           counted,
           NumLines
           ));
    repeat (20) @(posedge clk);
  end
  wait_done();
  check_memory();
  read_counters();
  rules_end_checks();
  rules_expect_no_rollback();
  for (int p = 0; p < NumPairs; p++) $display("pair %0d held at most %0d lines", p, most[p]);
  if (most[0] <= ResvLines)
    fail($sformatf("test setup: pair 0 never held more than its %0d reserved lines", ResvLines));
endtask

// PAIR_BUDGET ends each epoch at its start count plus the budget, also after the budget is
// written under traffic: no epoch of either core is longer than the budget in force when it
// opened, and nearly every epoch of a program with no other close trigger is exactly as long
task automatic rules_budget_test();
  int unsigned first_budget, second_budget, switch_at[NumCores];
  select_pairs("loads", NumPairs);
  first_budget  = 300;
  second_budget = 170;
  for (int p = 0; p < NumPairs; p++) budget[p] = first_budget;
  rules_begin();
  clear_marks();
  load_programs();
  do_reset(5);
  @(posedge clk);
  configure();
  start_cores();
  repeat (6000) @(posedge clk);
  for (int p = 0; p < NumPairs; p++) begin
    u_apb.write(pair_reg(p, OffBudget), second_budget);
    budget[p] = second_budget;
  end
  for (int c = 0; c < NumCores; c++) switch_at[c] = marker_at[c].size();
  wait_done();
  check_memory();
  read_counters();
  rules_end_checks();
  rules_expect_no_rollback();
  for (int c = 0; c < NumCores; c++) begin
    int unsigned exact, total;
    longint unsigned last;
    exact = 0;
    total = 0;
    last  = 0;
    for (int k = 0; k < marker_at[c].size(); k++) begin
      longint unsigned length, allowed;
      if (marker_at[c][k] == 0) continue;
      length  = marker_at[c][k] - last;
      last    = marker_at[c][k];

      // the epoch open at the write may still end at the first budget
      allowed = (k <= switch_at[c]) ? first_budget : second_budget;
      if (length > allowed || length == 0)
        fail($sformatf(
             "core %0d epoch %0d ends at %0d, %0d after the previous end, budget %0d",
             c,
             k,
             marker_at[c][k],
             length,
             allowed
             ));
      if (k > switch_at[c] + 1 || k + 1 < switch_at[c]) begin
        total++;
        if (length == allowed) exact++;
      end
    end
    $display("core %0d: %0d of %0d epochs exactly one budget long", c, exact, total);
    if (total < 20 || exact * 10 < total * 9)
      fail($sformatf(
           "core %0d: only %0d of %0d epochs were exactly one budget long", c, exact, total));
  end
endtask

// a pair fenced while its committed lines wait behind a held manager port: once the port runs
// again those lines drain, each byte once, so the pair's memory ends at the image of its last
// committed checkpoint, and its uncommitted lines never drain; the other pairs run to their
// own images (+pair)
task automatic rules_fence_drain_test();
  int unsigned pair;
  logic [31:0] status, commits, commits_at_hold;
  longint unsigned start, restored, checked;
  int unsigned bad;
  pair = first_pair_arg();
  select_pairs("stream", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 256;
  rules_begin();
  clear_marks();
  load_programs();
  do_reset(5);
  @(posedge clk);
  configure();
  for (int p = 0; p < NumPairs; p++) set_ras_policy(p, 1'b0, 16'hffff, 16'hffff);
  start_cores();
  repeat (4000) @(posedge clk);

  // committed lines pile up behind the held port while every checkpoint of the main core is
  // flipped. The flips start after the first commit seen with lines still held, because lines
  // committed before the hold may all have drained by then, and a pair whose next write finds
  // its set full of committed lines waits for the drain (Write path) and ends no epoch until the
  // port opens.
  mgr_hold_aw = 1;
  u_apb.read(pair_reg(pair, OffCommits), commits_at_hold);
  start = cycle;
  do begin
    repeat (20) @(posedge clk);
    u_apb.read(pair_reg(pair, OffCommits), commits);
    u_apb.read(pair_reg(pair, OffStatus), status);
  end while ((commits == commits_at_hold || status[26:16] == 0) && cycle - start < 20000);
  $display("[%0d] pair %0d: %0d commits behind the held port, %0d lines held", cycle, pair,
           commits - commits_at_hold, status[26:16]);
  fault_kind[2*pair] = FaultCkpt;
  fault_point[2*pair] = ctrl_in[2*pair].retired + 1;
  fault_bit[2*pair] = 9;
  fault_every[2*pair] = 1;
  start = cycle;
  repeat (600) @(posedge clk);
  u_apb.read(pair_reg(pair, OffStatus), status);
  $display("[%0d] pair %0d holds %0d lines behind the held port", cycle, pair, status[26:16]);
  status = '0;
  while (!status[1] && cycle - start < 20000) begin
    repeat (50) @(posedge clk);
    u_apb.read(pair_reg(pair, OffStatus), status);
  end
  if (!status[1]) begin
    fail($sformatf(
         "pair %0d not fenced %0d cycles after its checkpoints began to fail", pair, cycle - start
         ));
    mgr_hold_aw = 0;
    return;
  end
  restored = restored_at[2*pair];
  $display("[%0d] pair %0d fenced with %0d lines, last restored count %0d", cycle, pair,
           status[26:16], restored);
  if (status[26:16] == 0) fail("test setup: the fenced pair held no line behind the held port");
  if (restored == 0) fail("test setup: the pair was never restored before its fence");
  mgr_hold_aw = 0;

  // the fenced pair's lines drain or are dropped
  start = cycle;
  do begin
    repeat (100) @(posedge clk);
    u_apb.read(pair_reg(pair, OffStatus), status);
  end while (status[26:16] != 0 && cycle - start < 20000);
  if (status[26:16] != 0)
    fail($sformatf("fenced pair %0d still holds %0d lines", pair, status[26:16]));
  pair_on[pair] = 0;
  wait_done();
  for (int p = 0; p < NumPairs; p++) if (pair_on[p]) void'(refs[p].compare_image(memory));
  pair_on[pair] = 1;

  // memory of the fenced pair against its stores before the restored count
  bad = 0;
  checked = 0;
  foreach (refs[pair].hist[a]) begin
    longint signed newest;
    byte unsigned  value;
    newest = -1;
    for (int k = 0; k < refs[pair].hist[a].size(); k++)
    if ((refs[pair].hist[a][k] >> 8) < restored) begin
      newest = longint'(refs[pair].hist[a][k] >> 8);
      value  = refs[pair].hist[a][k] & 8'hff;
    end
    if (newest < 0) continue;
    checked++;
    if (memory.read_byte(a) != value) begin
      if (bad < 8)
        fail($sformatf(
             "fenced pair %0d byte 0x%0h = 0x%02h, its store at position %0d committed 0x%02h",
             pair,
             a,
             memory.read_byte(
                 a
             ),
             newest,
             value
             ));
      bad++;
    end
  end
  $display("fenced pair %0d: %0d committed bytes checked, %0d differ", pair, checked, bad);
  if (checked == 0) fail("test setup: no committed byte to check");

  // the fence halts the pair once more than it rolls back, so only the others are counted
  pair_on[pair] = 0;
  read_counters();
  pair_on[pair] = 1;
endtask

// PAIR_CTRL written with fence_clear set while the pair runs and is not fenced: the pulse
// restarts only a fenced pair, so no pair halts and every image holds
task automatic rules_fence_clear_running_test();
  select_pairs("stream", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 512;
  bp_pct = 10;
  rules_begin();
  clear_marks();
  load_programs();
  do_reset(5);
  @(posedge clk);
  configure();
  start_cores();
  for (int r = 0; r < 8 && !programs_done(); r++) begin
    int unsigned p;
    logic [31:0] status;
    p = r % NumPairs;
    repeat ($urandom_range(2500, 700)) @(posedge clk);
    u_apb.write(pair_reg(p, OffCtrl), 32'h3 | (32'(p) << 4));
    u_apb.read(pair_reg(p, OffCtrl), status);
    if (status[1]) fail($sformatf("PAIR_CTRL[%0d].fence_clear reads 1", p));
    u_apb.read(pair_reg(p, OffStatus), status);
    if (!status[0] || status[1] || status[2])
      fail($sformatf("pair %0d status 0x%08h after fence_clear while running", p, status));
  end
  wait_done();
  check_memory();
  read_counters();
  rules_end_checks();
  rules_expect_no_rollback();
endtask

// a two-beat write with lock set ahead of every store-conditional of an LR/SC program (+prog):
// the burst is refused with SLVERR and enters nothing, so the reservation that the LR set
// still holds and every SC ends as the ISA simulator's did
task automatic rules_burst_sc_test();
  string prog;
  int unsigned refused[NumPairs];
  ras_rec_t rec;
  if (!$value$plusargs("prog=%s", prog)) prog = "io_lrsc";
  select_pairs(prog, NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 128;
  io_prepare();
  for (int p = 0; p < NumPairs; p++) begin
    refused[p] = 0;
    for (int unsigned i = 0; i < traces[p].n; i++) begin
      if (traces[p].recs[i].kind != KindSc) continue;
      shaped_writes[p].push_back(rules_shape(ShapeExclusive, i, traces[p].recs[i]));
      refused[p]++;
    end
    if (refused[p] == 0) fail($sformatf("test setup: pair %0d program has no SC", p));
  end
  rules_begin();
  clear_marks();
  io_start();
  for (int p = 0; p < NumPairs; p++) set_ras_policy(p, 1'b0, 16'hffff, 16'hffff);
  io_finish();
  for (int p = 0; p < NumPairs; p++) begin
    io_check_lrsc(p);
    for (int c = 2 * p; c < 2 * p + 2; c++)
    if (rules_refused_b[c] != refused[p])
      fail($sformatf(
           "core %0d got %0d refusals, %0d refused writes were presented",
           c,
           rules_refused_b[c],
           refused[p]
           ));
    read_record(7 * p + SrcFirewall, rec);
    expect_record(rec, 7 * p + SrcFirewall, ErrBurst, SevUncorrected);
  end
  rules_expect_no_rollback();
endtask

// the cores present a write's AW and its first W beat in different cycles (+aw_lag or +w_lag
// cycles after the other channel), as AXI allows: every store, device write and atomic is
// still taken once and every image holds (+prog, +points upsets outside the i/o programs)
task automatic rules_write_lag_test();
  string prog;
  int unsigned points;
  if (!$value$plusargs("prog=%s", prog)) prog = "basic";
  if (!$value$plusargs("points=%d", points)) points = 0;
  if (!$value$plusargs("aw_lag=%d", aw_lag)) aw_lag = 0;
  if (!$value$plusargs("w_lag=%d", w_lag)) w_lag = 0;
  if (aw_lag == 0 && w_lag == 0) fail("test setup: neither +aw_lag nor +w_lag given");
  select_pairs(prog, NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 256;
  bp_pct = 20;
  rules_begin();
  clear_marks();
  if (prog.substr(0, 2) == "io_") begin
    io_prepare();
    io_start();
    io_finish();
  end else begin
    load_programs();
    do_reset(5);
    @(posedge clk);
    configure();
    start_cores();
    if (points > 0) inject_faults(points);
    wait_done();
    check_memory();
    read_counters();
  end
  rules_end_checks();
  if (points == 0) rules_expect_no_rollback();
endtask

// the release of reset is synchronized and takes effect at the second rising edge after
// rst_ni rises, so the outputs sampled at the first two edges are still those of reset
int unsigned rules_since_release;

always @(posedge clk) begin
  if (!rst_n) begin
    rules_since_release = 0;
  end else if (rules_since_release < 2) begin
    rules_since_release++;
    if (rules_watch) begin
      for (int c = 0; c < NumCores; c++)
      if ({core_rsp[c].aw_ready, core_rsp[c].w_ready, core_rsp[c].ar_ready, core_rsp[c].r_valid,
           core_rsp[c].b_valid, ctrl_out[c].ckpt_ready, ctrl_out[c].restore_valid,
           ctrl_out[c].restart, ctrl_out[c].irq_valid, ctrl_out[c].close_req} !== '0)
        fail($sformatf("core %0d port active at edge %0d after rst_ni rose", c, rules_since_release
             ));
      if ({mgr_req.aw_valid, mgr_req.w_valid, mgr_req.ar_valid, apb_rsp.pready, nmi} !== '0 ||
          fault_n !== 1'b1)
        fail(
            $sformatf(
            "manager, APB, NMI or fault_n active at edge %0d after rst_ni rose", rules_since_release
            ));
    end
  end
end

// an ERR_INJECT write while armed replaces the pending injection: a checkpoint flip armed
// first and a forced mismatch written over it give the forced mismatch alone (+pair)
task automatic rules_inject_replace_test();
  int unsigned pair;
  bit done;
  ras_rec_t rec;
  logic [31:0] status;
  pair = first_pair_arg();
  select_pairs("stream", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 512;
  rules_begin();
  start_run();
  for (int p = 0; p < NumPairs; p++) set_ras_policy(p, 1'b0, 16'hffff, 16'hffff);
  clear_marks();
  inject(InjCkpt, pair, 1'b0, 1'b0, 5);
  inject(InjMismatch, pair, 1'b0, 1'b0, 0);
  start_cores();
  wait_injected(20000, done);
  wait_done();
  check_memory();
  read_counters();
  rules_end_checks();
  read_record(7 * pair + SrcMismatch, rec);
  expect_record(rec, 7 * pair + SrcMismatch, ErrForced, SevUncorrected);
  u_apb.read(rec_reg(7 * pair + SrcCkpt, OffErrStatus), status);
  if (status[0])
    fail($sformatf(
         "checkpoint record of pair %0d holds kind %0d, the replaced injection took place",
         pair,
         status[8:4]
         ));
  if (halts_seen[pair] != 1)
    fail($sformatf("pair %0d halted %0d times for one forced mismatch", pair, halts_seen[pair]));
endtask

// core_ar_t fields of a shape
function automatic shaped_read_t rules_read_shape(shape_e kind, longint unsigned index, rec_t rec);
  shaped_write_t write;
  shaped_read_t  read;
  write = rules_shape(kind, index, rec);
  read.index = index;
  read.replace = write.replace;
  read.resp = write.resp;
  read.ar = '0;
  read.ar.addr = write.aw.addr;
  read.ar.len = write.aw.len;
  read.ar.size = write.aw.size;
  read.ar.burst = write.aw.burst;
  read.ar.lock = write.aw.lock;
  read.ar.cache = write.aw.cache;
  read.ar.prot = write.aw.prot;

  // the store's narrow beat becomes the load's own size at its address
  if (kind == ShapeNarrow) read.ar.size = 3'(rec.size);
  return read;
endfunction

// the shapes of the write test on loads spread over the program (+prog, +every, +points upsets,
// +exclusive adds the exclusive burst): accepted
// shapes return the load's bytes as the ISA simulator read them, refused ones come ahead of
// the load and get SLVERR or DECERR on every beat with a record, and no pair rolls back
task automatic rules_read_shapes_test();
  string prog;
  int unsigned every;
  int unsigned refused[NumPairs];
  shape_e first_refused[NumPairs];
  longint unsigned first_addr[NumPairs];
  bit exclusive;
  int unsigned points;
  if (!$value$plusargs("prog=%s", prog)) prog = "basic";
  if (!$value$plusargs("every=%d", every)) every = 5;
  exclusive = $test$plusargs("exclusive");
  if (!$value$plusargs("points=%d", points)) points = 0;
  select_pairs(prog, NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 256;
  bp_pct = 20;
  load_programs();
  for (int p = 0; p < NumPairs; p++) begin
    int unsigned loads, next_kind;
    loads = 0;
    next_kind = p;
    refused[p] = 0;
    for (int unsigned i = 0; i < traces[p].n; i++) begin
      rec_t rec;
      shape_e kind;
      int unsigned beat;
      rec = traces[p].recs[i];
      if (!(rec.kind inside {KindLoad, KindLoadU}) || is_device(rec.addr)) continue;
      loads++;
      if (loads % every != 0) continue;
      kind = shape_e'(next_kind % ShapeKinds);
      next_kind++;
      if (kind == ShapeExclusive && !exclusive) begin
        kind = shape_e'(next_kind % ShapeKinds);
        next_kind++;
      end
      beat = int'((rec.addr >> 4) & 3);

      // a two-beat wrap from an odd beat returns the load's beat at an offset the core's line
      // buffer does not follow, so a four-beat wrap stands in for it
      if (kind == ShapeWrap2 && beat % 2 == 0) kind = ShapeWrap4;
      if (int'(kind) >= ShapeAccepted) begin
        if (refused[p] == 0) begin
          first_refused[p] = kind;
          first_addr[p] = longint'(rules_read_shape(kind, i, rec).ar.addr);
        end
        refused[p]++;
        shaped_reads[p].push_back(rules_read_shape(kind, i, rec));
        kind = shape_e'((next_kind + 3) % ShapeAccepted);
        if (kind == ShapeWrap2 && beat % 2 == 0) kind = ShapeWrap4;
      end
      shaped_reads[p].push_back(rules_read_shape(kind, i, rec));
    end
    $display("pair %0d: %0d shaped reads, %0d of them refused, over %0d loads", p,
             shaped_reads[p].size(), refused[p], loads);
    if (refused[p] == 0 || shaped_reads[p].size() == refused[p])
      fail($sformatf("test setup: pair %0d program has too few loads", p));
  end
  rules_begin();
  clear_marks();
  do_reset(5);
  @(posedge clk);
  configure();
  io_region_write(RulesDeniedRegion, RulesDenied, RulesDenied + 64'hfff, 16'h0, 3'b001);
  for (int p = 0; p < NumPairs; p++) set_ras_policy(p, 1'b0, 16'hffff, 16'hffff);
  start_cores();
  if (points > 0) inject_faults(points);
  wait_done();
  check_memory();
  read_counters();
  rules_end_checks();
  if (points == 0) rules_expect_no_rollback();
  for (int p = 0; p < NumPairs; p++) begin
    ras_rec_t rec;
    for (int c = 2 * p; c < 2 * p + 2; c++)
    if (rules_refused_r[c] != refused[p] && (points == 0 || rules_refused_r[c] < refused[p]))
      fail($sformatf(
           "core %0d got %0d refused reads, %0d were presented", c, rules_refused_r[c], refused[p]
           ));
    read_record(7 * p + SrcFirewall, rec);
    expect_record(rec, 7 * p + SrcFirewall, rules_shape_error(first_refused[p]), SevUncorrected);
    if (rec.addr != first_addr[p])
      fail($sformatf(
           "pair %0d record address 0x%0h, the first refused read was at 0x%0h (%s)",
           p,
           rec.addr,
           first_addr[p],
           first_refused[p].name()
           ));
  end
endtask

// region table at the core port, probed by reads ahead of the program's loads: the lowest
// enabled region that holds a page decides, base and limit pages are inclusive, a disabled
// region holds nothing, and the allow mask is taken by the pair's domain
localparam longint unsigned RulesProbePage = 64'h9000_0;

function automatic longint unsigned rules_probe_addr(int unsigned k);
  case (k)
    0: return (RulesProbePage << 12) + 64'h10;
    1: return (RulesProbePage << 12) + 64'hff0;
    2: return (RulesProbePage + 1) << 12;
    3: return (RulesProbePage + 2) << 12;
    4: return (RulesProbePage + 3) << 12;
    5: return (RulesProbePage + 4) << 12;
    default: return (RulesProbePage + 6) << 12;
  endcase
endfunction

function automatic axi_resp_e rules_probe_resp(int unsigned k, int unsigned pair);
  case (k)
    2: return RespSlvErr;
    3, 4: return RespDecErr;
    5: return pair == 0 ? RespOkay : RespSlvErr;
    default: return RespOkay;
  endcase
endfunction

task automatic rules_fw_regions_test();
  int unsigned probes[NumPairs], refused[NumPairs];
  logic [15:0] all;
  select_pairs("basic", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 256;
  load_programs();
  for (int p = 0; p < NumPairs; p++) begin
    int unsigned loads;
    loads = 0;
    probes[p] = 0;
    refused[p] = 0;
    for (int unsigned i = 0; i < traces[p].n; i++) begin
      rec_t rec;
      shaped_read_t probe;
      rec = traces[p].recs[i];
      if (!(rec.kind inside {KindLoad, KindLoadU}) || is_device(rec.addr)) continue;
      loads++;
      if (loads % 6 != 0) continue;
      probe.index = i;
      probe.replace = 0;
      probe.ar = '0;
      probe.ar.addr = addr_t'(rules_probe_addr(probes[p] % 7));
      probe.ar.size = 3'd3;
      probe.ar.burst = BurstIncr;
      probe.ar.cache = 4'b0011;
      probe.resp = rules_probe_resp(probes[p] % 7, p);
      if (probe.resp != RespOkay) refused[p]++;
      shaped_reads[p].push_back(probe);
      probes[p]++;
    end
    if (probes[p] < 14) fail($sformatf("test setup: pair %0d has %0d probes", p, probes[p]));
  end
  all = '0;
  for (int p = 0; p < NumPairs; p++) all[p] = 1'b1;
  rules_begin();
  clear_marks();
  do_reset(5);
  @(posedge clk);
  configure();
  io_region_write(9, (RulesProbePage + 6) << 12, ((RulesProbePage + 6) << 12) + 64'hfff, all,
                  3'b001);
  io_region_write(10, (RulesProbePage + 1) << 12, ((RulesProbePage + 1) << 12) + 64'hfff, 16'h0,
                  3'b001);
  io_region_write(11, RulesProbePage << 12, ((RulesProbePage + 1) << 12) + 64'hfff, all, 3'b001);
  io_region_write(12, (RulesProbePage + 3) << 12, ((RulesProbePage + 3) << 12) + 64'hfff, all,
                  3'b000);
  io_region_write(13, (RulesProbePage + 4) << 12, ((RulesProbePage + 4) << 12) + 64'hfff, 16'h1,
                  3'b001);
  io_region_write(14, (RulesProbePage + 6) << 12, ((RulesProbePage + 6) << 12) + 64'hfff, 16'h0,
                  3'b001);
  for (int p = 0; p < NumPairs; p++) set_ras_policy(p, 1'b0, 16'hffff, 16'hffff);
  start_cores();
  wait_done();
  check_memory();
  read_counters();
  rules_end_checks();
  rules_expect_no_rollback();
  for (int p = 0; p < NumPairs; p++)
    for (int c = 2 * p; c < 2 * p + 2; c++)
      if (rules_refused_r[c] != refused[p])
        fail($sformatf(
             "core %0d got %0d refused probes, %0d of its %0d probes should be refused",
             c,
             rules_refused_r[c],
             refused[p],
             probes[p]
             ));
endtask

// the timeout record of a stall that began at since, with no main-core beat waiting, stamped
// from early to late cycles after PAIR_TIMEOUT stall cycles
task automatic hang_expect_timeout(int unsigned pair, longint unsigned since,
                                   int unsigned timeout, int unsigned early, int unsigned late);
  ras_rec_t rec;
  longint unsigned detected;
  read_record(7 * pair + SrcTimeout, rec);
  expect_record(rec, 7 * pair + SrcTimeout, ErrTimeout, SevUncorrected);
  detected = stamp_cycle(rec.stamp);
  $display("pair %0d: timeout recorded at %0d, %0d cycles after the stall began, address 0x%0h",
           pair, detected, longint'(detected) - longint'(since), rec.addr);
  if (detected < since + timeout - early || detected > since + timeout + late)
    fail($sformatf(
         "pair %0d timeout recorded %0d cycles after the stall began, expected %0d stall cycles",
         pair,
         longint'(detected) - longint'(since),
         timeout
         ));
  if (rec.addr != 0)
    fail($sformatf("timeout record address 0x%0h, no main-core beat was waiting", rec.addr));
  if (rec.status[1]) fail("timeout record shows overflow for one timeout");
  first_expect_empty(7 * pair + SrcMismatch);
  first_expect_empty(7 * pair + SrcFence);
endtask

// one rollback, to a committed end at or below the count at which the main core stopped
task automatic hang_expect_one_rollback(int unsigned pair, longint signed at);
  if (halts_seen[pair] != 1 || refs[pair].restarts != 1)
    fail($sformatf(
         "pair %0d halted %0d times and restarted %0d times, expected one rollback",
         pair,
         halts_seen[pair],
         refs[pair].restarts
         ));
  if (restored_at[2*pair] > longint'(at) || restored_at[2*pair] != restored_at[2*pair+1])
    fail($sformatf(
         "pair %0d restored counts %0d/%0d, expected one committed end at or below %0d",
         pair,
         restored_at[2*pair],
         restored_at[2*pair+1],
         at
         ));
endtask

// the main core stops for good in front of an ordinary 16-byte store, below its limit and with
// nothing outstanding, while its checker presents that store's AW and W together (or, with
// +queued_aw, its AW alone, the W beat following only after the stall timeout): the checker's
// write has nothing to compare with, so the compare times out PAIR_TIMEOUT stall cycles after
// the checker's last event, the pair rolls back and the program ends at its image (+pair).
// With +main_aw the main core presents the store's AW, which is taken, and then stops with its
// W beat held until the halt. A core whose AW was taken and which presents no beat does not
// wait for the block, so the checker's waiting W beat is a stall all the same.
localparam int unsigned RulesHangTimeout = 200;
localparam int unsigned RulesHangBudget = 400;
localparam longint unsigned RulesHangFrom = 1000;
localparam int unsigned RulesHangWait = 5200;

function automatic longint signed rules_hang_store(int unsigned pair, longint unsigned from);
  for (longint unsigned i = from; i + 1 < traces[pair].n; i++) begin
    rec_t first, second, previous;
    first = traces[pair].recs[i];
    second = traces[pair].recs[i+1];
    previous = traces[pair].recs[i-1];
    if (first.kind != KindStore || second.kind != KindStore || is_device(first.addr)) continue;
    if ((first.addr & 15) == 0 && (second.addr >> 4) == (first.addr >> 4) &&
        !(previous.kind == KindStore && (previous.addr >> 4) == (first.addr >> 4)))
      return longint'(i);
  end
  return -1;
endfunction

task automatic rules_hang_main_test();
  int unsigned pair, main_core, check_core;
  bit queued, main_aw, held_bad, w_bad;
  longint signed at;
  longint unsigned start, aw_seen, w_seen;
  longint unsigned main_taken, w_blocked, since;
  addr_t main_addr;
  logic [31:0] status;
  pair    = first_pair_arg();
  queued  = $test$plusargs("queued_aw");
  main_aw = $test$plusargs("main_aw");
  if (queued && main_aw) begin
    fail("test setup: +queued_aw and +main_aw together");
    return;
  end
  main_core  = 2 * pair;
  check_core = main_core + 1;
  select_pairs("stream", NumPairs);
  for (int p = 0; p < NumPairs; p++) pair_on[p] = p == pair;
  budget[pair] = RulesHangBudget;
  merge_stores = 1;
  load_programs();
  at = rules_hang_store(pair, RulesHangFrom);
  if (at < 0) begin
    fail("test setup: program stream has no 16-byte store to stop at");
    return;
  end
  if (main_aw) begin
    cut_at[main_core]    = longint'(at);
    cut_beats[main_core] = 0;
  end else begin
    freeze_at[main_core] = longint'(at);
  end
  if (queued) begin
    split_at[check_core]  = longint'(at);
    split_lag[check_core] = RulesHangTimeout + 30;
  end
  rules_begin();
  clear_marks();
  do_reset(5);
  @(posedge clk);
  configure();
  u_apb.write(pair_reg(pair, OffTimeout), RulesHangTimeout);
  checker_pair   = pair;
  checker_last   = 0;
  checker_free   = 0;
  checker_frozen = 0;
  watch_checker  = 1;
  start_cores();

  // the checker reaches the store while the main core stands in front of it, or with +main_aw
  // behind the store's taken AW
  start      = cycle;
  aw_seen    = 0;
  w_seen     = 0;
  main_taken = 0;
  main_addr  = '0;
  w_blocked  = 0;
  held_bad   = 0;
  w_bad      = 0;
  while (!ctrl_out[main_core].halt && cycle - start < 40000) begin
    @(posedge clk);

    // main core's store: AW taken, then nothing until the halt
    if (main_aw && main_taken == 0 && ctrl_in[main_core].retired == longint'(at) &&
        core_req[main_core].aw_valid && core_rsp[main_core].aw_ready) begin
      main_taken = cycle;
      main_addr  = core_req[main_core].aw.addr;
      $display("[%0d] main core's store at count %0d: aw 0x%0h size %0d taken, w %0b", cycle, at,
               core_req[main_core].aw.addr, core_req[main_core].aw.size,
               core_req[main_core].w_valid);
      if (core_req[main_core].w_valid || core_req[main_core].ar_valid ||
          reads_out[main_core] != 0 || core_req[main_core].aw.size != 3'd4 ||
          ctrl_out[main_core].limit <= longint'(at))
        fail($sformatf(
             "test setup: main core's store at %0d taken with w %0b, ar %0b, %0d reads out, size %0d, limit %0d",
             at,
             core_req[main_core].w_valid,
             core_req[main_core].ar_valid,
             reads_out[main_core],
             core_req[main_core].aw.size,
             ctrl_out[main_core].limit
             ));
    end else if (main_aw && main_taken != 0 && !held_bad &&
                 (core_req[main_core].aw_valid || core_req[main_core].w_valid ||
                  core_req[main_core].ar_valid || ctrl_in[main_core].retired != longint'(at))) begin
      held_bad = 1;
      fail($sformatf(
           "test setup: main core presents aw %0b w %0b ar %0b at count %0d, %0d cycles after its store's AW was taken",
           core_req[main_core].aw_valid,
           core_req[main_core].w_valid,
           core_req[main_core].ar_valid,
           ctrl_in[main_core].retired,
           cycle - main_taken
           ));
    end

    if (ctrl_in[check_core].retired == longint'(at) && core_req[check_core].aw_valid &&
        aw_seen == 0) begin
      aw_seen = cycle;
      $display("[%0d] checker presents the store at count %0d: aw 0x%0h size %0d, w %0b", cycle,
               at, core_req[check_core].aw.addr, core_req[check_core].aw.size,
               core_req[check_core].w_valid);
      if (main_aw && (main_taken == 0 || core_req[check_core].aw.addr != main_addr))
        fail($sformatf(
             "test setup: checker presents its store at 0x%0h, the main core's AW %s",
             core_req[check_core].aw.addr,
             main_taken == 0 ? "was not taken before" : $sformatf(
                 "was 0x%0h", main_addr
             )
             ));
      if (main_aw ? reads_out[main_core] != 0 : (!frozen[main_core] ||
          ctrl_in[main_core].retired != longint'(at) || reads_out[main_core] != 0 ||
          core_req[main_core].aw_valid || core_req[main_core].w_valid ||
          core_req[main_core].ar_valid))
        fail($sformatf(
             "test setup: main core at count %0d (frozen %0b, %0d reads out) when the checker presents its store at %0d",
             ctrl_in[main_core].retired,
             frozen[main_core],
             reads_out[main_core],
             at
             ));
      if (core_req[check_core].aw.size != 3'd4)
        fail($sformatf(
             "test setup: the checker's store at %0d has size %0d, not 16 bytes",
             at,
             core_req[check_core].aw.size
             ));
    end
    if (aw_seen != 0 && w_seen == 0 && core_req[check_core].w_valid) w_seen = cycle;

    // the checker's W beat has no main-core copy: presented, and not taken before the halt
    if (main_aw && aw_seen != 0 && !ctrl_out[main_core].halt && !w_bad) begin
      if (core_req[check_core].w_valid && core_rsp[check_core].w_ready) begin
        w_bad = 1;
        fail($sformatf(
             "checker's W beat of the store at %0d taken at %0d (waiting from %0d), the main core presented none",
             at,
             cycle,
             w_blocked
             ));
      end else if (w_blocked == 0 && core_req[check_core].w_valid) begin
        w_blocked = cycle;
      end else if (w_blocked != 0 && !core_req[check_core].w_valid) begin
        w_bad = 1;
        fail("test setup: the checker withdrew its W beat");
      end
    end
    if (aw_seen != 0 && cycle - aw_seen > RulesHangWait) break;
  end
  if (aw_seen == 0) begin
    fail($sformatf("test setup: the checker never presented its store at count %0d", at));
    dump_ports();
    finish_test();
  end
  if (!ctrl_out[main_core].halt) begin
    u_apb.read(rec_reg(7 * pair + SrcTimeout, OffErrStatus), status);
    fail($sformatf(
         "pair %0d not halted %0d cycles after its checker presented the store at count %0d with the main core stopped there (PAIR_TIMEOUT %0d, timeout record status 0x%03h)",
         pair,
         cycle - aw_seen,
         at,
         RulesHangTimeout,
         status
         ));
    dump_ports();
    dump_status();
    finish_test();
  end
  repeat (2) @(posedge clk);
  $display(
      "[%0d] pair %0d halted at %0d: checker's store presented at %0d (W at %0d), its last event at %0d",
      cycle, pair, halt_rise[pair], aw_seen, w_seen, checker_last);
  if (queued && w_seen != 0 && w_seen <= halt_rise[pair])
    fail("test setup: the checker's W beat came before the halt");

  // with +main_aw the stall begins once the checker's W beat waits, or at a later checker event
  since = checker_last;
  if (main_aw) begin
    if (main_taken == 0 || w_blocked == 0) begin
      fail($sformatf(
           "test setup: main core's AW taken at %0d, checker's W beat waiting from %0d",
           main_taken,
           w_blocked
           ));
      finish_test();
    end
    if (w_blocked > since) since = w_blocked;
    $display("[%0d] main core's AW taken at %0d, checker's W beat waiting from %0d", cycle,
             main_taken, w_blocked);
  end
  if (halt_rise[pair] < since + RulesHangTimeout - 2 ||
      halt_rise[pair] > since + RulesHangTimeout + 10)
    fail($sformatf(
         "pair %0d halted %0d cycles after its checker's last event or wait, PAIR_TIMEOUT is %0d",
         pair,
         halt_rise[pair] - since,
         RulesHangTimeout
         ));

  // the record of the timeout: no main-core beat waits, also with +main_aw, whose main core
  // presented no beat, so its address is 0
  repeat (8) @(posedge clk);
  hang_expect_timeout(pair, since, RulesHangTimeout, 2, 8);

  // the rollback restarts the pair, which runs to its end
  wait_done();
  watch_checker = 0;
  check_memory();
  read_counters();
  rules_end_checks();
  hang_expect_one_rollback(pair, at);
endtask
