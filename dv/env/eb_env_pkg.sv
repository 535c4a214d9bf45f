package eb_env_pkg;
  import eb_pkg::*;

  localparam int unsigned NumRegs = 32;
  localparam int unsigned LoadSlots = 4;
  localparam int unsigned Lookahead = 8;
  localparam int unsigned MaxSlots = 15;
  localparam int unsigned L1Lines = 32;

  // checkpoint words written by the core model
  localparam int unsigned CkptPcWord = 31;
  localparam int unsigned CkptCountWord = 32;
  localparam int unsigned CkptStoresWord = 33;
  localparam int unsigned CkptLoadsWord = 34;
  localparam int unsigned CkptPosWord = 35;
  localparam int unsigned CkptIrqWord = 36;

  // every pair runs in its own 16 MB window, with a device window and an
  // interrupt handler log at the top of it
  localparam longint unsigned PairWindowBase = 64'h8000_0000;
  localparam longint unsigned PairWindowSize = 64'h0100_0000;
  localparam longint unsigned DevOffset = 64'h00ff_0000;
  localparam longint unsigned DevSize = 64'h0001_0000;
  localparam longint unsigned IrqLogOffset = 64'h00fe_0000;
  localparam longint unsigned IrqLogSize = 64'h0001_0000;
  localparam int unsigned IrqRecordBytes = 16;

  typedef enum int {
    KindOther = 0,
    KindLoad  = 1,
    KindStore = 2,
    KindLoadU = 3,
    KindAmo   = 4,
    KindLr    = 5,
    KindSc    = 6
  } rec_kind_e;

  typedef enum int {
    FaultNone = 0,
    FaultAddr = 1,
    FaultData = 2,
    FaultStrb = 3,
    FaultCkpt = 4,
    FaultAttr = 5,
    FaultRead = 6
  } fault_kind_e;

  typedef struct {
    int unsigned     kind;
    int unsigned     rd;
    int unsigned     size;
    longint unsigned addr;
    longint unsigned data;
    longint unsigned rdval;
    longint unsigned pc;
    int unsigned     op;
    longint unsigned aux;
  } rec_t;

  // an interrupt taken by a core: its id and the count at which it was taken
  typedef struct {
    int unsigned     id;
    longint unsigned count;
  } irq_rec_t;

  // a device access of a program, in program order
  typedef struct {
    longint unsigned addr;
    int unsigned     size;
    longint unsigned data;
  } dev_rec_t;

  typedef longint unsigned word_q_t[$];
  typedef longint unsigned ckpt_words_t[CkptWords];

  int unsigned errors;
  longint unsigned cycle;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  function automatic longint unsigned window_of(int unsigned pair);
    return PairWindowBase + PairWindowSize * pair;
  endfunction

  // pair whose window holds the address, or -1
  function automatic int pair_of(longint unsigned addr);
    if (addr < PairWindowBase || addr >= PairWindowBase + PairWindowSize * NumPairs) return -1;
    return int'((addr - PairWindowBase) / PairWindowSize);
  endfunction

  function automatic bit is_device(longint unsigned addr);
    if (pair_of(addr) < 0) return 0;
    return ((addr - PairWindowBase) % PairWindowSize) >= DevOffset &&
        ((addr - PairWindowBase) % PairWindowSize) < DevOffset + DevSize;
  endfunction

  function automatic bit is_irq_log(longint unsigned addr);
    if (pair_of(addr) < 0) return 0;
    return ((addr - PairWindowBase) % PairWindowSize) >= IrqLogOffset &&
        ((addr - PairWindowBase) % PairWindowSize) < IrqLogOffset + IrqLogSize;
  endfunction


  // shared and refused pages of the i/o tests outside the pair windows, byte addresses with an
  // inclusive limit
  typedef struct {
    longint unsigned base;
    longint unsigned limit;
    bit              shared;
    bit              denied;
  } io_region_t;

  io_region_t io_regions[$];

  function automatic int io_region_of(longint unsigned addr);
    foreach (io_regions[r]) if (addr >= io_regions[r].base && addr <= io_regions[r].limit) return r;
    return -1;
  endfunction

  function automatic bit is_io_addr(longint unsigned addr);
    return io_region_of(addr) >= 0;
  endfunction

  function automatic bit is_shared(longint unsigned addr);
    int r;
    r = io_region_of(addr);
    return r >= 0 && io_regions[r].shared;
  endfunction

  function automatic bit is_denied(longint unsigned addr);
    int r;
    r = io_region_of(addr);
    return r >= 0 && io_regions[r].denied;
  endfunction

  // manager error responses: reads and writes of these 16-byte beats get SLVERR, only the
  // first one of each when mgr_slverr_once is set
  longint unsigned mgr_slverr_addr[$];
  bit mgr_slverr_once;

  // response given to those beats (SLVERR or DECERR), and the cycles of the erroneous R beats
  axi_resp_e mgr_error_resp;
  longint unsigned mgr_error_reads[$];

  // B responses of the manager port are held while set
  bit mgr_hold_b;

  // trace indices of a pair whose access is expected to be answered SLVERR
  longint unsigned expect_slverr_index[NumPairs][$];

  // a write burst that both cores of a pair present at a store of the program, in place of the
  // store's own beat (replace) or ahead of it without retiring, answered with resp; ahead of a
  // store-conditional only
  localparam int unsigned ShapeBeats = 8;

  typedef struct {
    longint unsigned index;
    bit              replace;
    core_aw_t        aw;
    int unsigned     beats;
    axi_w_t          w[ShapeBeats];
    axi_resp_e       resp;
  } shaped_write_t;

  shaped_write_t shaped_writes[NumPairs][$];

  // a read burst that both cores present for a load of the program, in place of its own AR
  // (replace) or ahead of it (answered resp on every beat, its data unused)
  typedef struct {
    longint unsigned index;
    bit              replace;
    core_ar_t        ar;
    axi_resp_e       resp;
  } shaped_read_t;

  shaped_read_t shaped_reads[NumPairs][$];

  typedef class eb_io_ref;
  typedef class eb_irq_ref;

  // one program, shared by both cores of a pair
  class eb_trace;
    rec_t            recs     [];
    longint unsigned init_regs[NumRegs];
    longint unsigned entry_pc;
    longint unsigned end_pc;
    int unsigned     n;
    string           name;

    function bit load(string path);
      int fd;
      int got;
      int unsigned kind, rd, size;
      int unsigned op;
      longint unsigned addr, data, rdval, pc, value, aux;
      name = path;
      fd   = $fopen(path, "r");
      if (fd == 0) begin
        fail($sformatf("cannot open trace %s", path));
        return 0;
      end
      got = $fscanf(fd, "%h", n);
      init_regs[0] = 0;
      for (int r = 1; r < NumRegs; r++) begin
        got = $fscanf(fd, "%h", value);
        init_regs[r] = value;
      end
      got  = $fscanf(fd, "%h", entry_pc);
      recs = new[n];
      for (int unsigned i = 0; i < n; i++) begin
        got = $fscanf(fd, "%h %h %h %h %h %h %h %h %h", kind, rd, size, addr, data, rdval, pc, op,
                      aux);
        if (got != 9) begin
          fail($sformatf("trace %s truncated at record %0d", path, i));
          $fclose(fd);
          return 0;
        end
        recs[i].kind = kind;
        recs[i].rd = rd;
        recs[i].size = size;
        recs[i].addr = addr;
        recs[i].data = data;
        recs[i].rdval = rdval;
        recs[i].pc = pc;
        recs[i].op = op;
        recs[i].aux = aux;
      end
      got = $fscanf(fd, "%h", end_pc);
      $fclose(fd);
      return 1;
    endfunction
  endclass

  // system memory contents, one 16-byte beat per entry
  class eb_image;
    logic [DataW-1:0] beats[longint unsigned];

    function void load(string path);
      int fd;
      int got;
      int unsigned count;
      longint unsigned addr;
      logic [DataW-1:0] data;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        fail($sformatf("cannot open memory file %s", path));
        return;
      end
      got = $fscanf(fd, "%h", count);
      for (int unsigned i = 0; i < count; i++) begin
        got = $fscanf(fd, "%h %h", addr, data);
        beats[addr>>4] = data;
      end
      $fclose(fd);
    endfunction

    function byte unsigned read_byte(longint unsigned addr);
      if (!beats.exists(addr >> 4)) return 0;
      return beats[addr>>4][8*(addr&15)+:8];
    endfunction

    function void write_beat(longint unsigned addr, logic [DataW-1:0] data, logic [StrbW-1:0] strb);
      logic [DataW-1:0] old;
      old = beats.exists(addr >> 4) ? beats[addr>>4] : '0;
      for (int b = 0; b < StrbW; b++) begin
        if (strb[b]) old[8*b+:8] = data[8*b+:8];
      end
      beats[addr>>4] = old;
    endfunction
  endclass

  // epoch semantics of one pair: a store may leave the block only after both
  // cores have ended its epoch in a pass without an injected fault
  class eb_pair_ref;
    int unsigned     pair;
    eb_io_ref        io;
    eb_irq_ref       irq;
    eb_trace         trace;
    longint unsigned win_base;
    longint unsigned win_size;
    bit              enabled;

    // byte address -> stores to it as {index, value}
    word_q_t         hist[longint unsigned];
    byte unsigned    final_image[longint unsigned];
    longint unsigned last_index[longint unsigned];
    longint unsigned prefix_bytes                  [];

    // device accesses in program order, and interrupt records expected in
    // the handler log at the end of the run
    dev_rec_t        dev_reads[$];
    dev_rec_t        dev_writes[$];
    irq_rec_t        irq_expected[$];
    longint unsigned irq_log_bytes;

    // markers of clean passes, per core
    bit              clean_main[longint unsigned];
    bit              clean_chk[longint unsigned];
    longint unsigned horizon;
    longint unsigned drained_bytes;

    // rollback bookkeeping
    bit              fault_pending;
    longint unsigned fault_bound;
    longint unsigned fault_cycle;
    int unsigned     faults_injected;
    int unsigned     rollbacks;
    int unsigned     restarts;
    int unsigned     restart_max;
    longint unsigned halt_cycle;
    bit              halted;

    // early closes observed at the main core
    int unsigned     markers;
    int unsigned     early_closes;
    longint unsigned last_marker;

    // first epoch: the reset checkpoints of both cores commit before any limit above 0
    bit              fault_first;
    bit              first_sent[2];
    bit              first_open;
    bit              first_bad;
    int unsigned     first_fails;
    int unsigned     first_restarts;

    function new(int unsigned pair_index, eb_trace source, longint unsigned base,
                 longint unsigned size);
      longint unsigned bytes;
      pair = pair_index;
      trace = source;
      win_base = base;
      win_size = size;
      prefix_bytes = new[source.n + 1];
      bytes = 0;
      for (int unsigned i = 0; i < source.n; i++) begin
        rec_t rec;
        longint unsigned value;
        bit writes;
        rec = source.recs[i];
        prefix_bytes[i] = bytes;
        writes = rec.kind == KindStore || rec.kind == KindAmo || (rec.kind == KindSc && rec.aux != 0);
        value = (rec.kind == KindAmo) ? rec.aux : rec.data;
        if (is_io_addr(rec.addr)) continue;
        if (is_device(rec.addr)) begin
          dev_rec_t access;
          access.addr = rec.addr;
          access.size = rec.size;
          access.data = (rec.kind == KindStore) ? rec.data : rec.rdval;
          if (rec.kind == KindStore) dev_writes.push_back(access);
          else if (rec.kind inside {KindLoad, KindLoadU}) dev_reads.push_back(access);
          continue;
        end
        if (writes) begin
          for (int unsigned b = 0; b < (1 << rec.size); b++) begin
            longint unsigned a;
            byte unsigned v;
            a = rec.addr + b;
            v = value[8*b+:8];
            hist[a].push_back((longint'(i) << 8) | v);
            final_image[a] = v;
          end
          bytes += (1 << rec.size);
        end
      end
      prefix_bytes[source.n] = bytes;
    endfunction

    function void reset();
      clean_main.delete();
      clean_chk.delete();
      last_index.delete();
      horizon = 0;
      fault_pending = 0;
      fault_first = 0;
      first_bad = 0;
      first_fails = 0;
      halted = 0;
      last_marker = 0;
      if (io != null) io.reset();
      if (irq != null) irq.reset();
    endfunction

    function void marker(bit from_checker, longint unsigned count, longint unsigned budget);
      if (!from_checker) begin
        markers++;
        if (count > last_marker && count - last_marker < budget && count < trace.n) early_closes++;
        last_marker = count;
      end
      if (fault_pending && (fault_first || count > fault_bound)) return;
      if (from_checker) clean_chk[count] = 1;
      else clean_main[count] = 1;
      if (clean_main.exists(count) && clean_chk.exists(count) && count > horizon) horizon = count;
    endfunction

    function void injected(longint unsigned bound);
      if (!fault_pending) begin
        fault_pending = 1;
        fault_bound   = bound;
        fault_cycle   = cycle;
      end else if (bound < fault_bound) begin
        fault_bound = bound;
      end
      faults_injected++;
    endfunction

    // a flip in a reset checkpoint: nothing of this pass may commit
    function void injected_first();
      injected(0);
      fault_first = 1;
      first_bad   = 1;
    endfunction

    // a core starts from its reset state and sends its reset checkpoint
    function void first_begin(bit from_checker);
      first_sent[from_checker] = 0;
      first_open = 0;
    endfunction

    function void first_stream_done(bit from_checker);
      if (!first_open) first_sent[from_checker] = 1;
    endfunction

    // the limit leaves 0 only at the commit of both reset checkpoints
    function void limit_seen(bit from_checker, longint unsigned limit);
      if (limit == 0 || first_open) return;
      if (!first_sent[0] || !first_sent[1])
        fail($sformatf(
             "pair %0d %s sees limit %0d before both reset checkpoints were accepted (main %0b, checker %0b)",
             pair,
             from_checker ? "checker" : "main core",
             limit,
             first_sent[0],
             first_sent[1]
             ));
      else if (first_bad)
        fail($sformatf("pair %0d limit raised to %0d although a reset checkpoint was upset", pair,
                       limit));
      first_open  = 1;
      first_fails = 0;
    endfunction

    // a restart with no restore words belongs to a detection before the first commit, one with
    // words needs a committed checkpoint
    function void restart_seen(bit from_checker, int unsigned words);
      if (words == 0) begin
        if (first_open)
          fail($sformatf("pair %0d %s restarted with no restore words after its first commit",
                         pair, from_checker ? "checker" : "main core"));
        first_sent[from_checker] = 0;
        if (!from_checker) begin
          first_fails++;
          first_restarts++;
          first_bad   = 0;
          fault_first = 0;
        end
      end else if (!first_open && (!first_sent[0] || !first_sent[1] || first_bad)) begin
        fail($sformatf(
             "pair %0d %s restored %0d words before its reset checkpoints could commit",
             pair,
             from_checker ? "checker" : "main core",
             words
             ));
      end
    endfunction

    // a byte at the manager port: a clean store of a closed epoch, in store order
    function void drained(longint unsigned addr, byte unsigned value);
      longint unsigned from;
      bit found;
      drained_bytes++;
      if (is_io_addr(addr)) return;
      if (is_irq_log(addr) && pair_of(addr) == int'(pair)) begin
        irq_log_bytes++;
        return;
      end
      if (addr < win_base || addr >= win_base + win_size) begin
        fail($sformatf("pair %0d wrote byte 0x%0h outside its window", pair, addr));
        return;
      end
      if (!hist.exists(addr)) begin
        fail($sformatf("pair %0d wrote byte 0x%0h that its program never stores", pair, addr));
        return;
      end
      from  = last_index.exists(addr) ? last_index[addr] : 0;
      found = 0;
      for (int k = 0; k < hist[addr].size(); k++) begin
        longint unsigned index;
        longint unsigned entry;
        entry = hist[addr][k];
        index = entry >> 8;
        if (index >= from && index < horizon && (entry & 8'hff) == value) begin
          last_index[addr] = index;
          found = 1;
          if (io != null) io.store_drained(index);
          break;
        end
      end
      if (!found)
        fail($sformatf(
             "pair %0d byte 0x%0h = 0x%02h is not from a closed clean epoch (horizon %0d)",
             pair,
             addr,
             value,
             horizon
             ));
    endfunction

    function longint unsigned waiting_bytes();
      longint unsigned committed;
      committed = prefix_bytes[(horizon<trace.n)?horizon : trace.n];
      return (committed > drained_bytes) ? committed - drained_bytes : 0;
    endfunction

    function int unsigned compare_image(eb_image image);
      int unsigned bad;
      bad = 0;
      foreach (final_image[a]) begin
        byte unsigned seen;
        seen = image.read_byte(a);
        if (seen != final_image[a]) begin
          if (bad < 8)
            fail($sformatf(
                 "pair %0d final memory 0x%0h = 0x%02h, reference 0x%02h",
                 pair,
                 a,
                 seen,
                 final_image[a]
                 ));
          bad++;
        end
      end
      if (bad >= 8) fail($sformatf("pair %0d: %0d bytes differ in all", pair, bad));
      return bad;
    endfunction

    // handler log in memory against the expected records, one 16-byte slot
    // each ({id, count}), and nothing written past the last one
    function int unsigned check_irq_log(eb_image image);
      int unsigned bad;
      longint unsigned base;
      bad  = 0;
      base = win_base + IrqLogOffset;
      foreach (irq_expected[k]) begin
        logic [DataW-1:0] seen;
        seen = image.beats.exists((base + IrqRecordBytes * k) >> 4) ?
            image.beats[(base+IrqRecordBytes*k)>>4] : '0;
        if (seen[63:0] != irq_expected[k].count || seen[127:64] != 64'(irq_expected[k].id)) begin
          fail($sformatf(
               "pair %0d handler log slot %0d holds id %0d count %0d, expected id %0d count %0d",
               pair,
               k,
               seen[127:64],
               seen[63:0],
               irq_expected[k].id,
               irq_expected[k].count
               ));
          bad++;
        end
      end
      if (image.beats.exists((base + IrqRecordBytes * irq_expected.size()) >> 4)) begin
        fail($sformatf("pair %0d handler log has a record past slot %0d", pair,
                       irq_expected.size()));
        bad++;
      end
      return bad;
    endfunction
  endclass

  // knobs shared by the testbench components
  int unsigned bp_pct;
  bit mgr_hold_writes;

  // one channel of the manager port held back while set
  bit mgr_hold_aw;
  bit mgr_hold_w;
  bit mgr_hold_reads;
  bit mgr_hold_r;
  int unsigned mgr_lat_max;
  int unsigned ckpt_gap_pct;
  bit merge_stores;

  // least write response latency; above mgr_lat_max it is the latency of every B, and reads
  // keep mgr_lat_max
  int unsigned mgr_b_lat_min;

  // core read path: ids in use, instructions looked ahead, L1 data cache
  int unsigned read_slots;
  int unsigned lookahead;
  bit l1_on;

  // a store may be presented with the count at the limit, ahead of the marker
  bit writes_at_limit;

  // cycles by which a write's AW or its first W beat follows the other
  int unsigned aw_lag;
  int unsigned w_lag;

  // device reads answered with other values than the commit log's
  bit dev_values_free;
  int unsigned fills_at_halt_max[NumCores];
  int unsigned fills_out[NumCores];
  int unsigned reads_out[NumCores];

  // a core that hangs once its count reaches hang_at with reads outstanding (0 never)
  longint unsigned hang_at[NumCores];
  bit hung[NumCores];

  // a core that stops once its count reaches freeze_at (0 never): it retires and presents
  // nothing more until its next halt, which it acknowledges, and then runs on as before
  longint unsigned freeze_at[NumCores];
  bit frozen[NumCores];

  // the store presented at count split_at (0 never) presents its W beat split_lag cycles after
  // its AW, once
  longint unsigned split_at[NumCores];
  int unsigned split_lag[NumCores];

  // the write or atomic presented at count cut_at (0 never) presents its AW and its first
  // cut_beats W beats, and holds the rest back until its core is halted, once. cut_held is set
  // while a beat is held back
  longint unsigned cut_at[NumCores];
  int unsigned cut_beats[NumCores];
  bit cut_held[NumCores];

  // epoch ends sent and the count of the last restore, per core
  longint unsigned marker_at[NumCores][$];
  longint unsigned restored_at[NumCores];
  longint unsigned l1_hits[NumCores];
  longint unsigned l1_fills[NumCores];
  bit wfi_end;
  int unsigned budget[NumPairs];
  bit core_run[NumCores];

  // a core model set here returns to its reset state at the next clock edge
  bit core_reset[NumCores];
  bit probe_first[NumCores];
  longint unsigned probe_addr[NumCores];
  int unsigned probe_done[NumCores];

  // checker stalls: the checker retires nothing for stall_len cycles once
  // its count passes each of these points
  longint unsigned stall_at[NumCores][$];
  int unsigned stall_len;

  // per-core fault plan, one shot unless fault_every
  fault_kind_e fault_kind[NumCores];
  longint unsigned fault_point[NumCores];
  int unsigned fault_bit[NumCores];
  bit fault_every[NumCores];
  bit fault_armed[NumCores];

  // upset of a core's epoch control, which once armed ends the epoch marker_gap instructions
  // below the limit, sends that checkpoint and then runs on to the limit
  int unsigned marker_gap[NumCores];
  bit marker_armed[NumCores];

  // the same upset at a fixed count instead (0 never): once armed, the core retires no further
  // than marker_count, also while its previous checkpoint stream is still going, and ends its
  // epoch at the first chance at or past that count below its limit
  longint unsigned marker_count[NumCores];

  // cycles a core waits at its limit before it sends the marker
  int unsigned marker_delay[NumCores];

  // interrupts taken by each core, cut back to the restored checkpoint
  irq_rec_t irq_taken[NumCores][$];

  // firewall set-up: a device region over every pair's device window, and
  // the shared attribute on a pair's window (atomics and exclusives)
  bit dev_regions;
  bit shared_window[NumPairs];

  eb_trace traces[NumPairs];
  eb_pair_ref refs[NumPairs];
  eb_image memory;

  // atomics and exclusive accesses of the trace
  function automatic bit rec_is_atomic(rec_t rec);
    return rec.kind >= 4;
  endfunction

  // value of a load or atomic from its 16-byte beat
  function automatic longint unsigned lane_value(logic [DataW-1:0] data, longint unsigned addr,
                                                 int unsigned size);
    longint unsigned raw;
    raw = data[8*(addr&15)+:64];
    if (size < 3) raw &= (64'd1 << (8 << size)) - 1;
    return raw;
  endfunction

  // device accesses and i/o log of one pair: each device read issues once, in program order,
  // after the epoch in front of it committed and the pair's older lines and device writes
  // have their B (I1, I2); device writes issue in program order after their epoch commits and
  // after the pair's older lines are freed (W2); no store after a device write drains before
  // that write's B (W3); a replay returns the value first returned for the same count (I4)
  class eb_io_ref;
    int unsigned     pair;
    eb_pair_ref      owner;
    longint unsigned dev_reads                     [$];
    longint unsigned dev_writes                    [$];
    int unsigned     reads_issued;
    int unsigned     writes_issued;
    int unsigned     writes_done;
    int unsigned     mgr_writes_out;
    longint unsigned first_data[longint unsigned];
    axi_resp_e       first_resp[longint unsigned];
    int unsigned     returns;
    int unsigned     replays;
    int unsigned     sc_answers;
    bit              spike_values;
    bit              allow_error[longint unsigned];
    int unsigned     errors_seen;

    function new(eb_pair_ref pair_ref);
      owner = pair_ref;
      pair = pair_ref.pair;
      spike_values = 1;
      for (int unsigned i = 0; i < owner.trace.n; i++) begin
        rec_t rec;
        rec = owner.trace.recs[i];
        if (!is_device(rec.addr) || is_denied(rec.addr)) continue;
        if (rec.kind == KindLoad || rec.kind == KindLoadU) dev_reads.push_back(i);
        else if (rec.kind == KindStore) dev_writes.push_back(i);
      end
      reset();
    endfunction

    function void reset();
      reads_issued = 0;
      writes_issued = 0;
      writes_done = 0;
      mgr_writes_out = 0;
      first_data.delete();
      first_resp.delete();
    endfunction

    // the pair's cacheable bytes in memory must hold the newest store older than index
    function void check_older_stores(longint unsigned index, string what);
      int unsigned bad;
      bad = 0;
      foreach (owner.hist[a]) begin
        longint signed newest;
        byte unsigned  value;
        newest = -1;
        for (int k = 0; k < owner.hist[a].size(); k++) begin
          if ((owner.hist[a][k] >> 8) < index) begin
            newest = longint'(owner.hist[a][k] >> 8);
            value  = owner.hist[a][k] & 8'hff;
          end
        end
        if (newest >= 0 && memory.read_byte(a) != value) begin
          if (bad < 4)
            fail($sformatf(
                 "pair %0d %s at position %0d: memory byte 0x%0h = 0x%02h, the newest older store (position %0d) wrote 0x%02h",
                 pair,
                 what,
                 index,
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
    endfunction

    // manager read of a device address by this pair
    function void mgr_read(longint unsigned addr);
      longint unsigned index;
      if (reads_issued >= dev_reads.size()) begin
        fail($sformatf(
             "pair %0d device read at 0x%0h issued again: the program has %0d device reads and all were issued",
             pair,
             addr,
             dev_reads.size()
             ));
        return;
      end
      index = dev_reads[reads_issued];
      if ((addr >> 4) != (owner.trace.recs[index].addr >> 4))
        fail($sformatf(
             "pair %0d device read %0d at 0x%0h, program order expects position %0d at 0x%0h",
             pair,
             reads_issued,
             addr,
             index,
             owner.trace.recs[index].addr
             ));
      if (owner.horizon < index)
        fail($sformatf(
             "pair %0d device read at position %0d issued before its epoch in front committed (clean markers reach %0d)",
             pair,
             index,
             owner.horizon
             ));
      if (mgr_writes_out != 0)
        fail($sformatf(
             "pair %0d device read at position %0d issued with %0d of its manager writes awaiting B",
             pair,
             index,
             mgr_writes_out
             ));
      check_older_stores(index, "device read");
      reads_issued++;
    endfunction

    // manager write of a device address by this pair, with its data beat
    function void mgr_write(longint unsigned addr, logic [DataW-1:0] data, logic [StrbW-1:0] strb);
      longint unsigned index;
      rec_t rec;
      logic [StrbW-1:0] want;
      if (writes_issued >= dev_writes.size()) begin
        fail($sformatf(
             "pair %0d device write at 0x%0h that the program never makes (or again)", pair, addr));
        return;
      end
      index = dev_writes[writes_issued];
      rec   = owner.trace.recs[index];
      want  = '0;
      for (int b = 0; b < (1 << rec.size); b++) want[(rec.addr&15)+b] = 1'b1;
      if ((addr >> 4) != (rec.addr >> 4) || strb != want)
        fail($sformatf(
             "pair %0d device write %0d at 0x%0h strobes 0x%04h, program order expects position %0d at 0x%0h strobes 0x%04h",
             pair,
             writes_issued,
             addr,
             strb,
             index,
             rec.addr,
             want
             ));
      else
        for (int b = 0; b < (1 << rec.size); b++)
        if (data[8*((rec.addr&15)+b)+:8] != rec.data[8*b+:8]) begin
          fail($sformatf(
               "pair %0d device write at position %0d byte %0d = 0x%02h, program stores 0x%02h",
               pair,
               index,
               b,
               data[8*((rec.addr&15)+b)+:8],
               rec.data[8*b+:8]
               ));
          break;
        end
      if (owner.horizon <= index)
        fail($sformatf(
             "pair %0d device write at position %0d issued before its epoch committed (clean markers reach %0d)",
             pair,
             index,
             owner.horizon
             ));
      check_older_stores(index, "device write");
      writes_issued++;
    endfunction

    function void device_b();
      if (writes_done >= writes_issued)
        fail($sformatf("pair %0d device B with no device write out", pair));
      else writes_done++;
    endfunction

    // a cacheable store drained: every device write before it has its B
    function void store_drained(longint unsigned index);
      int unsigned older;
      older = 0;
      foreach (dev_writes[k]) if (dev_writes[k] < index) older = k + 1;
      if (older > writes_done)
        fail($sformatf(
             "pair %0d store at position %0d drained before the B of device write at position %0d",
             pair,
             index,
             dev_writes[older-1]
             ));
    endfunction

    // a device read, atomic or exclusive access answered to the main core at count index
    function void returned(longint unsigned index, longint unsigned value, axi_resp_e resp);
      rec_t rec;
      longint unsigned want;
      returns++;
      if (resp != RespOkay && resp != RespExOkay) errors_seen++;
      if (resp == RespSlvErr && !allow_error.exists(index))
        fail($sformatf("pair %0d access at position %0d got SLVERR", pair, index));

      // a private access reads the pair's open lines, where a pending upset may have landed
      if (owner.fault_pending && index < owner.trace.n &&
          !is_device(owner.trace.recs[index].addr) && !is_shared(owner.trace.recs[index].addr))
        return;
      if (first_data.exists(index)) begin
        replays++;
        if (first_data[index] != value || first_resp[index] != resp)
          fail($sformatf(
               "pair %0d replay at position %0d returned 0x%0h %s, first returned 0x%0h %s",
               pair,
               index,
               value,
               resp.name(),
               first_data[index],
               first_resp[index].name()
               ));
        return;
      end
      first_data[index] = value;
      first_resp[index] = resp;
      if (index >= owner.trace.n) return;
      rec  = owner.trace.recs[index];
      want = rec.rdval & ((rec.size < 3) ? (64'd1 << (8 << rec.size)) - 1 : ~64'd0);
      if (spike_values && (resp == RespOkay || resp == RespExOkay) && rec.rd != 0 && (is_device(
              rec.addr
          ) || rec.kind == KindAmo || rec.kind == KindLr) && value != want)
        fail($sformatf(
             "pair %0d %s at position %0d returned 0x%0h, the ISA simulator read 0x%0h",
             pair,
             rec.kind == KindAmo ? "atomic" : (rec.kind == KindLr ? "load-reserved" : "device read"),
             index,
             value,
             want
             ));
      if (rec.kind == KindLr && resp != RespExOkay)
        fail($sformatf(
             "pair %0d load-reserved at position %0d answered %s, not EXOKAY",
             pair,
             index,
             resp.name()
             ));
    endfunction

    // a store-conditional's B: EXOKAY when it stored, as the ISA simulator did without
    // another pair on its line
    function void sc_result(longint unsigned index, axi_resp_e resp);
      rec_t rec;
      sc_answers++;
      if (index >= owner.trace.n) return;
      rec = owner.trace.recs[index];
      if (rec.kind != KindSc)
        fail($sformatf(
             "pair %0d exclusive write at position %0d, the program has no SC there", pair, index));
      else if (spike_values && (resp == RespExOkay) != (rec.rdval == 0))
        fail($sformatf(
             "pair %0d SC at position %0d answered %s, the ISA simulator %s",
             pair,
             index,
             resp.name(),
             rec.rdval == 0 ? "stored" : "failed"
             ));
    endfunction

    function void final_check();
      if (reads_issued != dev_reads.size())
        fail($sformatf(
             "pair %0d issued %0d of its %0d device reads", pair, reads_issued, dev_reads.size()));
      if (writes_issued != dev_writes.size() || writes_done != writes_issued)
        fail($sformatf(
             "pair %0d issued %0d of its %0d device writes, %0d with B",
             pair,
             writes_issued,
             dev_writes.size(),
             writes_done
             ));
      $display("pair %0d i/o: %0d device reads, %0d device writes, %0d answers, %0d replays", pair,
               reads_issued, writes_issued, returns, replays);
    endfunction
  endclass

  // interrupt delivery of one pair: a first delivery lands on an epoch boundary (Q1) or one
  // count after a boundary closed in front of a presented request (Q2); a restart at count r
  // delivers again, with its pulse, the logged delivery that the checkpoint at r has not taken,
  // with its id and count (Q3, Q4); no raised interrupt is lost (Q5)
  class eb_irq_ref;
    int unsigned     pair;
    eb_pair_ref      owner;
    bit              pending[int unsigned];
    longint unsigned log_count                      [$];
    int unsigned     log_id                         [$];
    longint unsigned owed_count                     [$];
    int unsigned     owed_id                        [$];
    bit              boundaries[longint unsigned];
    bit              taken_inside[longint unsigned];
    longint signed   last_count;
    int unsigned     deliveries;
    int unsigned     redeliveries;
    int unsigned     restarts;

    function new(eb_pair_ref pair_ref);
      owner = pair_ref;
      pair  = pair_ref.pair;
      reset();
    endfunction

    function void reset();
      pending.delete();
      log_count.delete();
      log_id.delete();
      owed_count.delete();
      owed_id.delete();
      boundaries.delete();
      taken_inside.delete();
      last_count = -1;
    endfunction

    function void raised(int unsigned id);
      pending[id] = 1;
    endfunction

    function void boundary(longint unsigned count);
      boundaries[count] = 1;
    endfunction

    function void delivered(int unsigned id, longint unsigned count, longint unsigned main_count,
                            longint unsigned chk_count);
      deliveries++;
      if (count < main_count || count < chk_count)
        fail($sformatf(
             "pair %0d interrupt %0d delivered at count %0d behind the cores (main %0d, checker %0d)",
             pair,
             id,
             count,
             main_count,
             chk_count
             ));
      if (longint'(count) <= last_count)
        fail($sformatf(
             "pair %0d interrupt %0d delivered at count %0d, not after the previous delivery at %0d",
             pair,
             id,
             count,
             last_count
             ));
      last_count = longint'(count);
      if (owed_count.size() > 0) begin
        if (id != owed_id[0] || count != owed_count[0])
          fail($sformatf(
               "pair %0d delivered interrupt %0d at %0d after restart, the log owes %0d at %0d",
               pair,
               id,
               count,
               owed_id[0],
               owed_count[0]
               ));
        void'(owed_count.pop_front());
        void'(owed_id.pop_front());
        redeliveries++;
        return;
      end
      if (!pending.exists(id)) begin
        fail($sformatf(
             "pair %0d delivered interrupt %0d at %0d, which is not pending for it", pair, id, count
             ));
        return;
      end
      pending.delete(id);
      log_count.push_back(count);
      log_id.push_back(id);
      $display("[%0d] pair %0d interrupt %0d delivered at count %0d", cycle, pair, id, count);
    endfunction

    function void restart(longint unsigned count);
      restarts++;
      if (owed_count.size() > 0)
        fail($sformatf(
             "pair %0d restarted at %0d with %0d logged interrupts not yet delivered again (next %0d at %0d)",
             pair,
             count,
             owed_count.size(),
             owed_id[0],
             owed_count[0]
             ));
      owed_count.delete();
      owed_id.delete();
      // a delivery at the restored count was taken by that checkpoint only when the main core
      // took it inside the epoch that ended there
      foreach (log_count[k]) begin
        if (log_count[k] > count || (log_count[k] == count && !taken_inside.exists(count))) begin
          owed_count.push_back(log_count[k]);
          owed_id.push_back(log_id[k]);
        end
      end
      last_count = longint'(count) - 1;
    endfunction

    // the main core reached a delivered count with its limit above it
    function void took_inside(longint unsigned count);
      taken_inside[count] = 1;
    endfunction

    // the logged delivery comes with the restart pulse itself
    function void restart_done();
      if (owed_count.size() > 0)
        fail($sformatf(
             "pair %0d: the logged interrupt %0d at count %0d did not come with the restart pulse",
             pair,
             owed_id[0],
             owed_count[0]
             ));
    endfunction

    // a presented request at the boundary moves the delivery one count later
    function bit presented_at(longint unsigned count);
      rec_t rec;
      longint unsigned position;

      // every handler store before the count takes one count of its own
      position = count;
      foreach (log_count[k]) if (log_count[k] < count) position--;
      if (position >= owner.trace.n) return 0;
      rec = owner.trace.recs[position];
      return rec.kind == KindStore || rec_is_atomic(
          rec
      ) || ((rec.kind == KindLoad || rec.kind == KindLoadU) && is_device(
          rec.addr
      ));
    endfunction

    function void final_check(bit expect_all);
      foreach (log_count[k]) begin
        longint unsigned c;
        c = log_count[k];
        if (!boundaries.exists(c) && !(c > 0 && boundaries.exists(c - 1) && presented_at(c - 1)))
          fail($sformatf(
               "pair %0d interrupt %0d delivered at count %0d, neither a boundary nor one after a boundary closed in front of a presented request",
               pair,
               log_id[k],
               c
               ));
      end
      if (owed_count.size() > 0)
        fail($sformatf(
             "pair %0d: %0d logged interrupts never delivered again after the last restart (first %0d at %0d)",
             pair,
             owed_count.size(),
             owed_id[0],
             owed_count[0]
             ));
      if (expect_all && pending.size() > 0) begin
        int unsigned first;
        void'(pending.first(first));
        fail($sformatf(
             "pair %0d: %0d raised interrupts never delivered (first %0d)",
             pair,
             pending.size(),
             first
             ));
      end
      $display("pair %0d interrupts: %0d delivered first, %0d again after %0d restarts", pair,
               log_count.size(), redeliveries, restarts);
    endfunction
  endclass

  // attach the i/o and interrupt models to every enabled pair
  function automatic void attach_io_models();
    for (int p = 0; p < NumPairs; p++) begin
      if (refs[p] == null) continue;
      refs[p].io  = new(refs[p]);
      refs[p].irq = new(refs[p]);
    end
  endfunction
  `include "eb_dev_model.svh"

  eb_dev_model devices;

  function automatic void init_env();
    errors = 0;
    cycle = 0;
    bp_pct = 0;
    mgr_hold_writes = 0;
    mgr_hold_aw = 0;
    mgr_hold_w = 0;
    mgr_hold_reads = 0;
    mgr_hold_r = 0;
    mgr_lat_max = 4;
    mgr_b_lat_min = 1;
    mgr_error_resp = RespSlvErr;
    mgr_error_reads.delete();
    mgr_hold_b = 0;
    ckpt_gap_pct = 0;
    merge_stores = 0;
    read_slots = LoadSlots;
    lookahead = Lookahead;
    l1_on = 0;
    writes_at_limit = 0;
    aw_lag = 0;
    w_lag = 0;
    dev_values_free = 0;
    wfi_end = 0;
    stall_len = 0;
    dev_regions = 0;
    memory = new();
    devices = new();
    for (int c = 0; c < NumCores; c++) begin
      core_run[c] = 0;
      core_reset[c] = 0;
      fills_at_halt_max[c] = 0;
      fills_out[c] = 0;
      l1_hits[c] = 0;
      l1_fills[c] = 0;
      probe_first[c] = 0;
      probe_addr[c] = 64'h80_0000_0000 - 64'h10;
      reads_out[c] = 0;
      hang_at[c] = 0;
      hung[c] = 0;
      freeze_at[c] = 0;
      frozen[c] = 0;
      split_at[c] = 0;
      split_lag[c] = 0;
      cut_at[c] = 0;
      cut_beats[c] = 0;
      cut_held[c] = 0;
      restored_at[c] = 0;
      probe_done[c] = 0;
      fault_kind[c] = FaultNone;
      fault_armed[c] = 0;
      fault_every[c] = 0;
      marker_gap[c] = 0;
      marker_count[c] = 0;
      marker_delay[c] = 0;
      marker_armed[c] = 0;
    end
    for (int p = 0; p < NumPairs; p++) begin
      budget[p] = 1024;
      shared_window[p] = 0;
      shaped_writes[p].delete();
      shaped_reads[p].delete();
    end
  endfunction

endpackage
