// device windows on the manager port: the k-th read of a pair returns the
// value of that pair's k-th device read in the commit log, and writes are
// checked in order against the log's device stores
class eb_dev_model;
  int unsigned reads_done [NumPairs];
  int unsigned writes_done[NumPairs];
  dev_rec_t    writes_seen[NumPairs][$];

  // read latency in cycles from +dev_read_lat (0 keeps the memory's latency), and the start
  // of each pair since reset, bumped when a test runs a pair again after fence_clear
  int unsigned read_latency;
  int unsigned generation[NumPairs];
  int unsigned stale_answers[NumPairs];
  longint unsigned stale_cycle[NumPairs];

  // answers to reads of an earlier start are held back while set, and a later read with the
  // same ID waits behind the held one, as AXI orders them
  bit hold_stale[NumPairs];

  localparam logic [DataW-1:0] StaleAnswer = {StrbW{8'he7}};

  // registers in place of the commit log's values, for reads of any burst shape: each 8-byte
  // register reads as its own address under a tag, and every beat read is kept in order
  localparam longint unsigned RegisterTag = 64'hdec0_0000_0000_0000;

  bit regs_on;
  longint unsigned regs_seen[NumPairs][$];

  function new();
    if (!$value$plusargs("dev_read_lat=%d", read_latency)) read_latency = 0;
    for (int p = 0; p < NumPairs; p++) begin
      reads_done[p]  = 0;
      writes_done[p] = 0;
      generation[p] = 0;
      stale_answers[p] = 0;
      stale_cycle[p] = 0;
      hold_stale[p] = 0;
    end
    regs_on = 0;
  endfunction

  // the pair runs its program again from reset
  function void restart(int unsigned p);
    reads_done[p]  = 0;
    writes_done[p] = 0;
    writes_seen[p].delete();
    generation[p]++;
  endfunction

  // an answer to a read issued before the pair's restart carries StaleAnswer, which no program
  // reads, so a core that receives it shows the stale answer
  function logic [DataW-1:0] answer(longint unsigned addr, int unsigned issued_in,
                                    logic [DataW-1:0] data);
    int p;
    p = pair_of(addr);
    if (p < 0 || issued_in == generation[p]) return data;
    stale_answers[p]++;
    stale_cycle[p] = cycle;
    return StaleAnswer;
  endfunction

  function bit held(longint unsigned addr, int unsigned issued_in);
    int p;
    p = pair_of(addr);
    return p >= 0 && hold_stale[p] && issued_in != generation[p];
  endfunction

  function int unsigned generation_of(longint unsigned addr);
    int p;
    p = pair_of(addr);
    return (p < 0) ? 0 : generation[p];
  endfunction

  function logic [DataW-1:0] register_beat(longint unsigned addr);
    longint unsigned beat;
    beat = addr & ~64'hf;
    return {RegisterTag | (beat + 8), RegisterTag | beat};
  endfunction

  function void register_issue(longint unsigned addr);
    int p;
    p = pair_of(addr);
    if (p >= 0) reads_done[p]++;
  endfunction

  function logic [DataW-1:0] register_read(longint unsigned addr);
    int p;
    p = pair_of(addr);
    if (p >= 0) regs_seen[p].push_back(addr & ~64'hf);
    return register_beat(addr);
  endfunction

  function logic [DataW-1:0] read(longint unsigned addr, int unsigned size);
    int p;
    int unsigned k;
    int unsigned lane;
    dev_rec_t expected;
    logic [DataW-1:0] data;
    p = pair_of(addr);
    data = {StrbW{8'h5a}};
    if (p < 0 || refs[p] == null) begin
      fail($sformatf("device read at 0x%0h outside every running pair", addr));
      return data;
    end
    k = reads_done[p]++;
    if (k >= refs[p].dev_reads.size()) begin
      fail($sformatf(
           "pair %0d device read %0d at 0x%0h, the program makes only %0d",
           p,
           k,
           addr,
           refs[p].dev_reads.size()
           ));
      return data;
    end
    expected = refs[p].dev_reads[k];
    if (addr != expected.addr || size != expected.size)
      fail($sformatf(
           "pair %0d device read %0d at 0x%0h size %0d, the program reads 0x%0h size %0d",
           p,
           k,
           addr,
           size,
           expected.addr,
           expected.size
           ));
    lane = int'(expected.addr & 15);
    for (int b = 0; b < (1 << expected.size); b++) data[8*(lane+b)+:8] = expected.data[8*b+:8];
    return data;
  endfunction

  function void write(longint unsigned addr, logic [DataW-1:0] data, logic [StrbW-1:0] strb);
    int p;
    int unsigned k;
    int unsigned lane;
    dev_rec_t expected;
    dev_rec_t seen;
    logic [StrbW-1:0] want;
    p = pair_of(addr);
    if (p < 0 || refs[p] == null) begin
      fail($sformatf("device write at 0x%0h outside every running pair", addr));
      return;
    end

    // strobes name the bytes, so the record takes the lowest one
    seen.addr = addr & ~64'hf;
    seen.size = 0;
    seen.data = 0;
    for (int b = StrbW - 1; b >= 0; b--) if (strb[b]) seen.addr = (addr & ~64'hf) + b;
    for (int b = 0; b < 8; b++)
    if (int'(seen.addr & 15) + b < StrbW) seen.data[8*b+:8] = data[8*(int'(seen.addr&15)+b)+:8];
    seen.size = $clog2($countones(strb));
    writes_seen[p].push_back(seen);
    k = writes_done[p]++;
    if (k >= refs[p].dev_writes.size()) begin
      fail($sformatf(
           "pair %0d device write %0d at 0x%0h, the program makes only %0d",
           p,
           k,
           addr,
           refs[p].dev_writes.size()
           ));
      return;
    end
    expected = refs[p].dev_writes[k];
    lane = int'(expected.addr & 15);
    want = '0;
    for (int b = 0; b < (1 << expected.size); b++) want[lane+b] = 1'b1;
    if ((addr & ~64'hf) != (expected.addr & ~64'hf) || strb != want) begin
      fail($sformatf(
           "pair %0d device write %0d at 0x%0h strobes 0x%04h, the program writes 0x%0h size %0d",
           p,
           k,
           addr,
           strb,
           expected.addr,
           expected.size
           ));
      return;
    end
    for (int b = 0; b < (1 << expected.size); b++) begin
      if (data[8*(lane+b)+:8] != expected.data[8*b+:8]) begin
        fail($sformatf(
             "pair %0d device write %0d at 0x%0h byte %0d = 0x%02h, the program writes 0x%02h",
             p,
             k,
             expected.addr,
             b,
             data[8*(lane+b)+:8],
             expected.data[8*b+:8]
             ));
        break;
      end
    end
  endfunction

  // every device access of the program reached the port exactly once
  function void check_done(int unsigned p);
    if (refs[p] == null) return;
    if (reads_done[p] != refs[p].dev_reads.size())
      fail($sformatf(
           "pair %0d made %0d device reads, the program makes %0d",
           p,
           reads_done[p],
           refs[p].dev_reads.size()
           ));
    if (writes_done[p] != refs[p].dev_writes.size())
      fail($sformatf(
           "pair %0d made %0d device writes, the program makes %0d",
           p,
           writes_done[p],
           refs[p].dev_writes.size()
           ));
  endfunction
endclass
