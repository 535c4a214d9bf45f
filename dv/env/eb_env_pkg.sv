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
    FaultCkpt = 4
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
      halted = 0;
      last_marker = 0;
    endfunction

    function void marker(bit from_checker, longint unsigned count, longint unsigned budget);
      if (!from_checker) begin
        markers++;
        if (count > last_marker && count - last_marker < budget && count < trace.n) early_closes++;
        last_marker = count;
      end
      if (fault_pending && count > fault_bound) return;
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

    // a byte at the manager port: a clean store of a closed epoch, in store order
    function void drained(longint unsigned addr, byte unsigned value);
      longint unsigned from;
      bit found;
      drained_bytes++;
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
  int unsigned mgr_lat_max;
  int unsigned ckpt_gap_pct;
  bit merge_stores;

  // core read path: ids in use, instructions looked ahead, L1 data cache
  int unsigned read_slots;
  int unsigned lookahead;
  bit l1_on;

  // a store may be presented with the count at the limit, ahead of the marker
  bit writes_at_limit;
  int unsigned fills_at_halt_max[NumCores];
  int unsigned fills_out[NumCores];
  int unsigned reads_out[NumCores];

  // a core that hangs once its count reaches hang_at with reads outstanding (0 never)
  longint unsigned hang_at[NumCores];
  bit hung[NumCores];

  // epoch ends sent and the count of the last restore, per core
  longint unsigned marker_at[NumCores][$];
  longint unsigned restored_at[NumCores];
  longint unsigned l1_hits[NumCores];
  longint unsigned l1_fills[NumCores];
  bit wfi_end;
  int unsigned budget[NumPairs];
  bit core_run[NumCores];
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

  // interrupts taken by each core, cut back to the restored checkpoint
  irq_rec_t irq_taken[NumCores][$];

  // firewall set-up: a device region over every pair's device window, and
  // the shared attribute on a pair's window (atomics and exclusives)
  bit dev_regions;
  bit shared_window[NumPairs];

  eb_trace traces[NumPairs];
  eb_pair_ref refs[NumPairs];
  eb_image memory;

`include "eb_dev_model.svh"

  eb_dev_model devices;

  function automatic void init_env();
    errors = 0;
    cycle = 0;
    bp_pct = 0;
    mgr_lat_max = 4;
    ckpt_gap_pct = 0;
    merge_stores = 0;
    read_slots = LoadSlots;
    lookahead = Lookahead;
    l1_on = 0;
    writes_at_limit = 0;
    wfi_end = 0;
    stall_len = 0;
    dev_regions = 0;
    memory = new();
    devices = new();
    for (int c = 0; c < NumCores; c++) begin
      core_run[c] = 0;
      fills_at_halt_max[c] = 0;
      fills_out[c] = 0;
      l1_hits[c] = 0;
      l1_fills[c] = 0;
      probe_first[c] = 0;
      probe_addr[c] = 64'h80_0000_0000 - 64'h10;
      reads_out[c] = 0;
      hang_at[c] = 0;
      hung[c] = 0;
      restored_at[c] = 0;
      probe_done[c] = 0;
      fault_kind[c] = FaultNone;
      fault_armed[c] = 0;
      fault_every[c] = 0;
    end
    for (int p = 0; p < NumPairs; p++) begin
      budget[p] = 1024;
      shared_window[p] = 0;
    end
  endfunction

endpackage
