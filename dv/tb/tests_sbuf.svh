localparam int SbufDetectFirst = 0;
localparam int SbufDetectLast = 12;
localparam int SbufAcceptFirst = -2;
localparam int SbufAcceptLast = 8;
localparam int unsigned SbufDetectShots = 120;
localparam int unsigned SbufDrainLimit = 20000;
localparam int unsigned SbufDetectHits = 2;
localparam int unsigned SbufLimitAimCycles = 2000;
localparam int unsigned SbufMarkerDelays = 4;
localparam int unsigned SbufCoincidence = 6;
localparam int unsigned SbufCoincidencesMin = 10;
localparam longint unsigned SbufRegion = 64'h0020_0000;

// instructions between a reader's two own stores, time for the lookahead of the second line
localparam int unsigned SbufOwnLead = 8;

// manager write bursts
typedef struct {
  int unsigned     pair;
  longint unsigned addr;
  int unsigned     len;
  int unsigned     beat;
  bit              device;
  byte unsigned    bytes[longint unsigned];
  longint unsigned last_cycle;
} sbuf_burst_t;

typedef struct {
  longint unsigned at;
  longint unsigned addr;
  byte unsigned    value;
} sbuf_byte_t;

bit              sbuf_watch;
bit              sbuf_keep_bytes;
sbuf_burst_t     sbuf_aw_q          [       $];
axi_w_t          sbuf_w_q           [       $];
longint unsigned sbuf_w_at          [       $];
sbuf_byte_t      sbuf_drained       [NumPairs] [$];

// new-line writes of the main cores
longint unsigned sbuf_arrivals      [NumPairs] [$];
longint unsigned sbuf_arrival_count [NumPairs];
longint unsigned sbuf_last_line     [NumPairs];
bit              sbuf_aw_held       [NumPairs];

// first beats of the main cores' writes to new lines
longint unsigned sbuf_accepts       [NumPairs] [$];
longint unsigned sbuf_accept_line   [NumPairs];
bit              sbuf_in_burst      [NumPairs];

// drain order: each byte from a store newer than the last one drained there, and below the
// count that both cores have passed with a marker since the last restore
bit              sbuf_check_order;
longint unsigned sbuf_order_last    [NumPairs] [longint unsigned];
count_t          sbuf_mark          [NumCores];
bit              sbuf_mark_halted   [NumCores];
bit              sbuf_mark_restore  [NumCores];
longint unsigned sbuf_order_checked [NumPairs];
int unsigned     sbuf_order_faults;

// burst checks
bit              sbuf_check_epochs;
bit              sbuf_check_shared;
int unsigned     sbuf_bursts_checked[NumPairs];

initial begin
  sbuf_watch = 0;
  sbuf_keep_bytes = 0;
  sbuf_check_epochs = 0;
  sbuf_check_shared = 0;
  sbuf_check_order = 0;
  sbuf_order_faults = 0;
end

// the core model takes its restored count at the restart edge, so the count is read one cycle
// after the halt ends
always @(posedge clk) begin
  for (int c = 0; c < NumCores; c++) begin
    if (!rst_n) begin
      sbuf_mark[c] = '0;
      sbuf_mark_halted[c] = 0;
      sbuf_mark_restore[c] = 0;
    end else if (ctrl_out[c].halt) begin
      sbuf_mark_halted[c] = 1;
    end else if (sbuf_mark_halted[c]) begin
      sbuf_mark_halted[c]  = 0;
      sbuf_mark_restore[c] = 1;
    end else if (sbuf_mark_restore[c]) begin
      sbuf_mark[c] = restored_at[c];
      sbuf_mark_restore[c] = 0;
    end
    if (rst_n && ctrl_in[c].marker) sbuf_mark[c] = ctrl_in[c].retired;
  end
end

function automatic void sbuf_order_byte(int unsigned p, longint unsigned addr, byte unsigned value,
                                        longint unsigned at);
  longint unsigned bound;
  longint signed last, found;
  if (is_irq_log(addr) || refs[p] == null || !refs[p].hist.exists(addr)) return;
  bound = sbuf_mark[2*p] < sbuf_mark[2*p+1] ? sbuf_mark[2*p] : sbuf_mark[2*p+1];
  last  = sbuf_order_last[p].exists(addr) ? sbuf_order_last[p][addr] : -1;
  found = -1;
  foreach (refs[p].hist[addr][h]) begin
    longint signed index;
    index = longint'(refs[p].hist[addr][h] >> 8);
    if (found < 0 && index > last && index < longint'(bound) &&
        (refs[p].hist[addr][h] & 8'hff) == value)
      found = index;
  end
  sbuf_order_checked[p]++;
  if (found >= 0) begin
    sbuf_order_last[p][addr] = found;
    return;
  end
  sbuf_order_faults++;
  if (sbuf_order_faults <= 4)
    fail($sformatf(
         "pair %0d byte 0x%0h = 0x%02h drained at %0d matches no store after the last one drained there (%0d) and below %0d, the count both cores have passed",
         p,
         addr,
         value,
         at,
         last,
         bound
         ));
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    sbuf_aw_q.delete();
    sbuf_w_q.delete();
    sbuf_w_at.delete();
    for (int p = 0; p < NumPairs; p++) begin
      sbuf_aw_held[p] = 0;
      sbuf_last_line[p] = '1;
      sbuf_accept_line[p] = '1;
      sbuf_in_burst[p] = 0;
      sbuf_order_last[p].delete();
    end
  end else if (sbuf_watch) begin
    for (int p = 0; p < NumPairs; p++) begin
      if (core_req[2*p].aw_valid && !sbuf_aw_held[p]) begin
        longint unsigned line;
        line = longint'(core_req[2*p].aw.addr) >> LineOffW;
        if (line != sbuf_last_line[p] && !is_device(longint'(core_req[2*p].aw.addr))) begin
          sbuf_arrivals[p].push_back(cycle);
          sbuf_arrival_count[p]++;
          if (sbuf_arrivals[p].size() > 256) void'(sbuf_arrivals[p].pop_front());
        end
        sbuf_last_line[p] = line;
      end
      sbuf_aw_held[p] = core_req[2*p].aw_valid && !core_rsp[2*p].aw_ready;
      if (core_req[2*p].w_valid && core_rsp[2*p].w_ready) begin
        if (!sbuf_in_burst[p] && sbuf_last_line[p] != sbuf_accept_line[p] && !is_device(
                sbuf_last_line[p] << LineOffW
            )) begin
          sbuf_accepts[p].push_back(cycle);
          if (sbuf_accepts[p].size() > 256) void'(sbuf_accepts[p].pop_front());
        end
        if (!sbuf_in_burst[p]) sbuf_accept_line[p] = sbuf_last_line[p];
        sbuf_in_burst[p] = !core_req[2*p].w.last;
      end
    end

    if (mgr_req.aw_valid && mgr_rsp.aw_ready) begin
      sbuf_burst_t burst;
      burst.pair = int'(mgr_req.aw.id >> MgrTrkW);
      burst.addr = longint'(mgr_req.aw.addr);
      burst.len = int'(mgr_req.aw.len);
      burst.beat = 0;
      burst.device = is_device(burst.addr);
      sbuf_aw_q.push_back(burst);
    end
    if (mgr_req.w_valid && mgr_rsp.w_ready) begin
      sbuf_w_q.push_back(mgr_req.w);
      sbuf_w_at.push_back(cycle);
    end
    while (sbuf_aw_q.size() > 0 && sbuf_w_q.size() > 0) begin
      axi_w_t beat;
      longint unsigned base, at;
      beat = sbuf_w_q.pop_front();
      at   = sbuf_w_at.pop_front();
      base = (sbuf_aw_q[0].addr & ~64'hf) + 16 * sbuf_aw_q[0].beat;
      for (int b = 0; b < StrbW; b++)
      if (beat.strb[b]) begin
        sbuf_aw_q[0].bytes[base+b] = beat.data[8*b+:8];
        if (sbuf_keep_bytes && !sbuf_aw_q[0].device && sbuf_aw_q[0].pair < NumPairs) begin
          sbuf_byte_t entry;
          entry.at = at;
          entry.addr = base + b;
          entry.value = beat.data[8*b+:8];
          sbuf_drained[sbuf_aw_q[0].pair].push_back(entry);
        end
        if (sbuf_check_order && !sbuf_aw_q[0].device && sbuf_aw_q[0].pair < NumPairs)
          sbuf_order_byte(sbuf_aw_q[0].pair, base + b, beat.data[8*b+:8], at);
      end
      if (sbuf_aw_q[0].beat == sbuf_aw_q[0].len) begin
        sbuf_burst_t done;
        done = sbuf_aw_q.pop_front();
        done.last_cycle = at;
        if (!done.device && done.pair < NumPairs) begin
          if (sbuf_check_epochs) sbuf_epoch_burst(done);
          if (sbuf_check_shared) sbuf_shared_burst(done);
        end
      end else begin
        sbuf_aw_q[0].beat++;
      end
    end
  end
end

task automatic sbuf_trim_drained(int unsigned p, longint unsigned keep);
  while (sbuf_drained[p].size() > 0 && sbuf_drained[p][0].at + keep < cycle)
    void'(sbuf_drained[p].pop_front());
endtask

// bytes drained between a detection and its restart come from stores below the restored
// position, because every later store belonged to a discarded epoch (Rollback, retries and fence)
function automatic int unsigned sbuf_check_discarded(int unsigned p, longint unsigned from,
                                                     longint unsigned to, longint unsigned restored,
                                                     inout longint unsigned checked);
  int unsigned bad;
  bad = 0;
  for (int k = 0; k < sbuf_drained[p].size(); k++) begin
    sbuf_byte_t entry;
    bit older;
    entry = sbuf_drained[p][k];
    if (entry.at < from || entry.at > to) continue;
    if (is_irq_log(entry.addr) || !refs[p].hist.exists(entry.addr)) continue;
    checked++;
    older = 0;
    for (int h = 0; h < refs[p].hist[entry.addr].size(); h++)
    if ((refs[p].hist[entry.addr][h] >> 8) < restored &&
          (refs[p].hist[entry.addr][h] & 8'hff) == entry.value)
      older = 1;
    if (!older) begin
      if (bad < 4)
        fail($sformatf(
             "pair %0d byte 0x%0h = 0x%02h drained at cycle %0d, between the detection and the restart, matches no store below the restored position %0d",
             p,
             entry.addr,
             entry.value,
             entry.at,
             restored
             ));
      bad++;
    end
  end
  return bad;
endfunction

// forced mismatches of pair 0 at every offset from its stores to new lines, counted from the
// store's arrival and from the acceptance of its first beat; restart within 100 cycles (Halt,
// restore and restart) is checked by the core models
function automatic string sbuf_missing(ref int unsigned covered[int], input int first,
                                       input int last, output int unsigned missing);
  string text;
  text = "";
  missing = 0;
  for (int d = first; d <= last; d++)
  if (!covered.exists(d) || covered[d] < SbufDetectHits) begin
    text = {text, $sformatf(" %0d", d)};
    missing++;
  end
  return text;
endfunction

// every line drains and is freed once the programs end (Commit, Manager port)
task automatic sbuf_wait_drained();
  logic [31:0] status;
  longint unsigned start;
  bit busy;
  while (!programs_done()) @(posedge clk);
  start = cycle;
  do begin
    busy = 0;
    repeat (256) @(posedge clk);
    for (int p = 0; p < NumPairs; p++) begin
      if (!pair_on[p]) continue;
      u_apb.read(pair_reg(p, OffStatus), status);
      if (status[26:16] != '0) busy = 1;
    end
  end while (busy && cycle - start < SbufDrainLimit);
  if (busy) begin
    for (int p = 0; p < NumPairs; p++) begin
      if (!pair_on[p]) continue;
      u_apb.read(pair_reg(p, OffStatus), status);
      if (status[26:16] != '0)
        fail($sformatf(
             "pair %0d still holds %0d lines %0d cycles after its program ended",
             p,
             status[26:16],
             SbufDrainLimit
             ));
    end
    dump_ports();
    finish_test();
  end
endtask

// bytes of a pair's program that two stores write with the same value, where a drained byte
// cannot tell a discarded store from an older one
function automatic int unsigned sbuf_shared_values(int unsigned p);
  int unsigned shared;
  shared = 0;
  foreach (refs[p].hist[addr]) begin
    bit seen[byte unsigned];
    if (is_irq_log(addr)) continue;
    for (int h = 0; h < refs[p].hist[addr].size(); h++) begin
      byte unsigned value;
      value = refs[p].hist[addr][h] & 8'hff;
      if (seen.exists(value)) begin
        shared++;
        break;
      end
      seen[value] = 1;
    end
  end
  return shared;
endfunction

// last AW of pair 0's main core
core_aw_t sbuf_last_aw;

always @(posedge clk)
  if (core_req[0].aw_valid && core_rsp[0].aw_ready)
    sbuf_last_aw = core_req[0].aw;

// the next store of a stream lies in another line
function automatic bit sbuf_line_end(core_aw_t aw);
  longint unsigned next;
  next = longint'(aw.addr) + (longint'(aw.len) + 1) * (64'd1 << aw.size);
  return (next >> LineOffW) != (longint'(aw.addr) >> LineOffW);
endfunction

task automatic sbuf_detect_sweep_test();
  string prog, text;
  int unsigned covered[int];
  int unsigned accepted[int];
  longint unsigned checked_bytes;
  int unsigned shots, tries, missing, missing_accept, shared;
  int accept_first;
  if (!$value$plusargs("prog=%s", prog)) prog = "scatter_unique";

  // a first beat accepted in its arrival cycle, as a held lookahead result allows, is never
  // accepted two cycles after a detection, because the halted core presents nothing new
  if (!$value$plusargs("accept_first=%d", accept_first)) accept_first = SbufAcceptFirst;
  select_pairs("stream", NumPairs);
  program_of[0] = prog;
  budget[0] = 256;
  start_run();
  shared = sbuf_shared_values(0);
  if (shared != 0) begin
    fail($sformatf(
         "test setup: program %s writes %0d bytes with a value that another store to the byte also writes",
         prog,
         shared
         ));
    return;
  end
  sbuf_watch = 1;
  sbuf_keep_bytes = 1;
  sbuf_check_order = 1;
  for (int p = 0; p < NumPairs; p++) sbuf_order_checked[p] = 0;
  clear_marks();
  start_cores();
  shots = 0;
  tries = 0;
  checked_bytes = 0;
  while (tries < SbufDetectShots && !programs_done()) begin
    int unsigned halts_before;
    longint unsigned seen;
    longint unsigned detect, restart_at, shot_at;
    logic [31:0] commits_at, commits_now;
    count_t limit_at;
    bit aim_limit;
    tries++;

    // A detection lands in the wait of a queued new-line store, whose first beat is then taken
    // and dropped in the cycle after (offset -1), only when the store's line has no held
    // lookahead. Streams rarely wait so, except in the first store of an epoch that starts on a
    // new line, behind a new limit. Every fourth shot aims there while offset -1 lacks hits.
    aim_limit = tries % 4 == 0 && (!accepted.exists(-1) || accepted[-1] < SbufDetectHits);
    if (aim_limit) begin
      longint unsigned since;
      since = cycle;
      limit_at = ctrl_out[0].limit;
      aim_limit = 0;
      while (!programs_done() && cycle - since < SbufLimitAimCycles) begin
        @(posedge clk);
        if (ctrl_out[0].limit != limit_at && sbuf_line_end(sbuf_last_aw)) begin
          aim_limit = 1;
          break;
        end
        limit_at = ctrl_out[0].limit;
      end
      if (programs_done()) break;
      if (aim_limit) repeat ($urandom_range(2, 0)) @(posedge clk);
    end

    // otherwise a new-line store of pair 0, then a random lead
    if (!aim_limit) begin
      seen = sbuf_arrival_count[0];
      while (sbuf_arrival_count[0] == seen && !programs_done()) @(posedge clk);
      if (programs_done()) break;
      repeat ($urandom_range(14, 0)) @(posedge clk);
    end
    halts_before = halts_seen[0];
    shot_at = cycle;
    u_apb.write(RegErrInject, 32'h1 | (32'(ErrTargetForced) << 4));
    while (halts_seen[0] == halts_before && cycle - shot_at < 400) @(posedge clk);
    if (halts_seen[0] == halts_before) begin
      fail($sformatf("forced mismatch written at cycle %0d did not halt pair 0", shot_at));
      break;
    end
    detect = halt_rise[0] - 1;

    while (ctrl_out[0].halt && cycle - shot_at < 4000) @(posedge clk);
    if (ctrl_out[0].halt) begin
      fail("pair 0 still halted 4,000 cycles after a forced mismatch");
      break;
    end
    restart_at = cycle;

    // first beats accepted after the detection are those the halted pair drops
    for (int k = 0; k < sbuf_arrivals[0].size(); k++) begin
      longint signed offset;
      offset = longint'(detect) - longint'(sbuf_arrivals[0][k]);
      if (offset >= SbufDetectFirst && offset <= SbufDetectLast) covered[int'(offset)]++;
    end
    for (int k = 0; k < sbuf_accepts[0].size(); k++) begin
      longint signed offset;
      offset = longint'(detect) - longint'(sbuf_accepts[0][k]);
      if (offset >= accept_first && offset <= SbufAcceptLast) accepted[int'(offset)]++;
    end
    @(posedge clk);
    void'(sbuf_check_discarded(0, halt_rise[0], restart_at, restored_at[0], checked_bytes));
    shots++;
    sbuf_trim_drained(0, 8000);

    // two commits before the next shot, so no epoch fails three times
    u_apb.read(pair_reg(0, OffCommits), commits_at);
    do begin
      repeat (64) @(posedge clk);
      u_apb.read(pair_reg(0, OffCommits), commits_now);
    end while (commits_now - commits_at < 2 && !programs_done());

    void'(sbuf_missing(covered, SbufDetectFirst, SbufDetectLast, missing));
    void'(sbuf_missing(accepted, accept_first, SbufAcceptLast, missing_accept));
    if (missing == 0 && missing_accept == 0) break;
  end
  sbuf_wait_drained();
  wait_done();
  check_memory();
  read_counters();
  sbuf_check_order = 0;
  $display(
      "%0d detections, %0d bytes drained between a detection and its restart checked, %0d drained bytes checked for order",
      shots, checked_bytes, sbuf_order_checked[0]);
  if (shots == 0) fail("no forced mismatch rolled pair 0 back");
  text = sbuf_missing(covered, SbufDetectFirst, SbufDetectLast, missing);
  $display("offsets %0d..%0d from a new-line store's arrival seen fewer than %0d times:%s",
           SbufDetectFirst, SbufDetectLast, SbufDetectHits, text);
  if (missing != 0)
    fail($sformatf(
         "%0d offsets from a new-line store's arrival had fewer than %0d detections:%s",
         missing,
         SbufDetectHits,
         text
         ));
  text = sbuf_missing(accepted, accept_first, SbufAcceptLast, missing);
  $display("offsets %0d..%0d from a new-line first beat's acceptance seen fewer than %0d times:%s",
           accept_first, SbufAcceptLast, SbufDetectHits, text);
  if (missing != 0)
    fail($sformatf(
         "%0d offsets from a new-line first beat's acceptance had fewer than %0d detections:%s",
         missing,
         SbufDetectHits,
         text
         ));
  if (sbuf_order_checked[0] == 0) fail("no drained byte of pair 0 was checked for order");
endtask

// every committed line drains with all the bytes that its epoch stored to it, the last store's
// included (Commit)
function automatic int sbuf_epoch_of(int unsigned p, longint unsigned index);
  for (int k = 0; k < marker_at[2*p].size(); k++) if (index < marker_at[2*p][k]) return k;
  return -1;
endfunction

function automatic void sbuf_epoch_burst(sbuf_burst_t burst);
  int unsigned p;
  int epoch;
  longint unsigned line, first, index;
  p = burst.pair;
  if (refs[p] == null || burst.bytes.size() == 0) return;
  void'(burst.bytes.first(first));
  if (!refs[p].hist.exists(first) || refs[p].hist[first].size() != 1) return;
  index = refs[p].hist[first][0] >> 8;
  epoch = sbuf_epoch_of(p, index);
  if (epoch < 0) begin
    fail($sformatf("pair %0d drained store %0d at 0x%0h before its epoch ended", p, index, first));
    return;
  end
  line = first >> LineOffW;
  for (longint unsigned a = line << LineOffW; a < (line + 1) << LineOffW; a++) begin
    longint unsigned stored;
    int stored_epoch;
    if (!refs[p].hist.exists(a)) continue;
    stored = refs[p].hist[a][0] >> 8;
    stored_epoch = sbuf_epoch_of(p, stored);
    if (stored_epoch == epoch && !burst.bytes.exists(a))
      fail($sformatf(
           "pair %0d line 0x%0h of the epoch ending at %0d drained without byte 0x%0h of store %0d",
           p,
           line << LineOffW,
           marker_at[2*p][epoch],
           a,
           stored
           ));
    else if (stored_epoch != epoch && burst.bytes.exists(a))
      fail($sformatf(
           "pair %0d line 0x%0h of the epoch ending at %0d drained byte 0x%0h of store %0d of another epoch",
           p,
           line << LineOffW,
           marker_at[2*p][epoch],
           a,
           stored
           ));
    else if (burst.bytes.exists(a) && burst.bytes[a] != (refs[p].hist[a][0] & 8'hff))
      fail($sformatf(
           "pair %0d byte 0x%0h drained as 0x%02h, store %0d wrote 0x%02h",
           p,
           a,
           burst.bytes[a],
           stored,
           refs[p].hist[a][0] & 8'hff
           ));
  end
  sbuf_bursts_checked[p]++;
endfunction

function automatic bit sbuf_stores_once(int unsigned p);
  longint unsigned a;
  bit more;
  more = refs[p].hist.first(a);
  while (more) begin
    if (refs[p].hist[a].size() != 1) return 0;
    more = refs[p].hist.next(a);
  end
  return 1;
endfunction

// cycles from a main core's last accepted W beat to its marker
localparam int unsigned SbufMarkerGaps = 8;

longint unsigned sbuf_last_beat [NumPairs];
int unsigned     sbuf_marker_gap[NumPairs] [SbufMarkerGaps];

always @(posedge clk) begin
  for (int p = 0; p < NumPairs; p++) begin
    if (!rst_n) begin
      sbuf_last_beat[p] = 0;
    end else begin
      if (ctrl_in[2*p].marker && sbuf_last_beat[p] != 0 && cycle - sbuf_last_beat[p] < SbufMarkerGaps &&
          ctrl_in[2*p].retired > 0 && ctrl_in[2*p].retired <= traces[p].n &&
          traces[p].recs[ctrl_in[2*p].retired-1].kind == KindStore)
        sbuf_marker_gap[p][cycle-sbuf_last_beat[p]]++;
      if (core_req[2*p].w_valid && core_rsp[2*p].w_ready && core_req[2*p].w.last)
        sbuf_last_beat[p] = cycle;
    end
  end
end

// epochs that end right behind a store, with the marker sent 0 to 3 cycles after the core
// reaches its limit, so 1 to 4 cycles after the store's last beat
task automatic sbuf_marker_sweep_test();
  int unsigned ends_behind_store[NumPairs][SbufMarkerDelays];
  int unsigned markers_done[NumPairs];
  select_pairs("stream", NumPairs);
  merge_stores = 1;

  // with +at_limit the next store is presented at the limit, in the marker's cycle
  writes_at_limit = $test$plusargs("at_limit");
  for (int p = 0; p < NumPairs; p++) budget[p] = 241 + 6 * p;
  load_programs();

  // each address is stored once, so a drained byte names its store
  for (int p = 0; p < NumPairs; p++)
    if (pair_on[p] && !sbuf_stores_once(p)) begin
      fail($sformatf("test setup: pair %0d stores an address more than once", p));
      return;
    end
  do_reset(5);
  @(posedge clk);
  configure();
  sbuf_watch = 1;
  sbuf_check_epochs = 1;
  sbuf_check_order = 1;
  for (int p = 0; p < NumPairs; p++) begin
    markers_done[p] = 0;
    sbuf_bursts_checked[p] = 0;
    sbuf_order_checked[p] = 0;
    for (int g = 0; g < SbufMarkerGaps; g++) sbuf_marker_gap[p][g] = 0;
    for (int d = 0; d < SbufMarkerDelays; d++) ends_behind_store[p][d] = 0;
  end
  start_cores();

  // the delay of the next marker changes at every marker of the main core
  while (!programs_done()) begin
    @(posedge clk);
    for (int p = 0; p < NumPairs; p++) begin
      if (!pair_on[p] || marker_at[2*p].size() == markers_done[p]) continue;
      while (markers_done[p] < marker_at[2*p].size()) begin
        longint unsigned end_count;
        end_count = marker_at[2*p][markers_done[p]];
        if (end_count > 0 && end_count <= traces[p].n &&
            traces[p].recs[end_count-1].kind == KindStore)
          ends_behind_store[p][marker_delay[2*p]]++;
        markers_done[p]++;
      end
      marker_delay[2*p]   = markers_done[p] % SbufMarkerDelays;
      marker_delay[2*p+1] = (markers_done[p] + 1) % SbufMarkerDelays;
    end
  end
  sbuf_wait_drained();
  wait_done();
  check_memory();
  read_counters();
  sbuf_check_order = 0;
  for (int p = 0; p < NumPairs; p++) begin
    if (!pair_on[p]) continue;
    $display(
        "pair %0d: %0d bursts checked, %0d drained bytes checked for order, epochs ending behind a store by marker delay 0..3: %0d %0d %0d %0d",
        p, sbuf_bursts_checked[p], sbuf_order_checked[p], ends_behind_store[p][0],
        ends_behind_store[p][1], ends_behind_store[p][2], ends_behind_store[p][3]);
    begin
      string text;
      text = "";
      for (int g = 0; g < SbufMarkerGaps; g++)
      text = {text, $sformatf(" %0d", sbuf_marker_gap[p][g])};
      $display("pair %0d: markers 0..%0d cycles behind the last beat of the epoch's last store:%s",
               p, SbufMarkerGaps - 1, text);
    end
    for (int d = 0; d < SbufMarkerDelays; d++)
    if (ends_behind_store[p][d] == 0)
      fail($sformatf("pair %0d: no epoch ended behind a store with marker delay %0d", p, d));
    for (int g = 1; g <= SbufMarkerDelays; g++)
    if (sbuf_marker_gap[p][g] == 0)
      fail($sformatf(
           "pair %0d: no marker %0d cycles behind the last beat of its epoch's last store", p, g));
    if (sbuf_order_checked[p] == 0) fail($sformatf("pair %0d: no drained byte was checked", p));
    if (refs[p].rollbacks != 0) fail($sformatf("pair %0d rolled back with no upset", p));
    if (writes_at_limit) begin
      $display("pair %0d: %0d markers with a write presented", p, marker_write_waits[2*p]);
      if (marker_write_waits[2*p] == 0)
        fail($sformatf("test setup: pair %0d never sent a marker with a write presented", p));
    end
  end
endtask

// two pairs race for the last pool lines while the manager holds every write; no pair above its
// limit and no pool grant past the buffer size (Quota)
task automatic sbuf_pool_race_test();
  int unsigned lines[NumPairs];
  int unsigned racers, limit, peak;
  longint unsigned start;
  bit waiting[NumPairs];
  if (NumPairs < 4) begin
    fail("the pool race needs four pairs");
    return;
  end
  racers = 2;
  limit  = 400;
  select_pairs("stream_long", racers);
  for (int p = 0; p < racers; p++) begin
    budget[p] = 16384;
    line_limit_of[p] = limit;
  end
  merge_stores = 1;
  start_run();

  // the other pairs are enabled with cores that never start, so they hold no line and their
  // reservations count in full
  for (int p = racers; p < NumPairs; p++) u_apb.write(pair_reg(p, OffCtrl), 32'h1 | (32'(p) << 4));
  reset_sets_ref();
  for (int p = racers; p < NumPairs; p++) active_ref[p] = 1;
  for (int p = 0; p < racers; p++) u_apb.write(pair_reg(p, OffPairHeadroom), 0);
  quota_run_start();
  start_cores();

  // PAIR_STATUS.lines of every pair while the racers fill the pool
  start = cycle;
  peak  = 0;
  do begin
    int unsigned held;
    repeat (32) @(posedge clk);
    read_lines(lines);
    held = 0;
    for (int p = 0; p < NumPairs; p++) begin
      held += (lines[p] < ResvLines) ? ResvLines : lines[p];
      if (lines[p] > ((line_limit_ref(p) > ResvLines) ? line_limit_ref(p) : ResvLines))
        fail($sformatf("pair %0d holds %0d lines, its limit is %0d", p, lines[p], line_limit_ref(p)
             ));
    end
    if (held > NumLines)
      fail($sformatf(
           "the pairs hold %0d lines with every reservation counted in full, over %0d",
           held,
           NumLines
           ));
    if (held > peak) peak = held;
  end while (cycle - sets_changed_at < 2048 && cycle - start < 80000);
  fill_sets(1000);

  // both racers must wait with a write at the end, or there was no race for the last line
  for (int p = 0; p < racers; p++) begin
    waiting[p] = core_req[2*p].w_valid && !core_rsp[2*p].w_ready;
    $display("racer %0d holds %0d lines, %s", p, lines[p],
             waiting[p] ? "waits with a write" : "has no write waiting");
  end
  $display("peak %0d of %0d lines with the reservations counted in full", peak, NumLines);
  if (peak != NumLines)
    fail($sformatf("test setup: the pool was not spent, peak %0d of %0d", peak, NumLines));
  for (int p = 0; p < racers; p++)
    if (!waiting[p]) fail($sformatf("test setup: racer %0d has no write waiting for a line", p));
  release_writes(8);
  end_quota_run();
endtask

// reads of a line whose two copies drained and were freed, against allocations in its set by
// another pair's stores, by its shared atomics (+alloc=atomic) or by the reader itself
// (+alloc=own) (Memory view, Atomics)
function automatic void sbuf_push(ref rec_t recs[$], input int unsigned kind,
                                  input longint unsigned addr, input longint unsigned data,
                                  input longint unsigned rdval, input longint unsigned pc);
  rec_t rec;
  rec = '{default: 0};
  rec.kind = kind;
  rec.pc = pc;
  if (kind != KindOther) begin
    rec.size = 3;
    rec.addr = addr;
    rec.data = data;
  end
  if (kind == KindLoad) begin
    rec.rd = 5;
    rec.rdval = rdval;
  end
  recs.push_back(rec);
endfunction

function automatic void sbuf_install(int unsigned p, ref rec_t recs[$]);
  traces[p].n = recs.size();
  traces[p].recs = new[recs.size()];
  foreach (recs[k]) traces[p].recs[k] = recs[k];
  traces[p].end_pc = traces[p].entry_pc + 4 * recs.size();
  refs[p] = new(p, traces[p], WindowBase + WindowSize * p, WindowSize);
endfunction

task automatic sbuf_fwd_alloc_test();
  string alloc;
  int unsigned rounds, writer, coincidences, loads;
  longint unsigned line, set_span, pc;
  longint unsigned value[longint unsigned];
  rec_t recs[$];
  if (!$value$plusargs("alloc=%s", alloc)) alloc = "other";
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 24;
  if (alloc != "own" && NumPairs < 2) begin
    fail("an allocation by another pair needs two pairs");
    return;
  end
  writer = (alloc == "own") ? 0 : 1;

  // a shared atomic allocates only every few hundred cycles, so its reader loads for longer
  loads  = (alloc == "atomic") ? 64 : 16;
  select_pairs("stream", NumPairs);
  for (int p = 0; p < NumPairs; p++) pair_on[p] = p <= writer;
  if (alloc == "atomic") begin
    io_regions_setup();
    dev_regions = 1;
  end
  load_programs();
  set_span = longint'(NumSets) * LineBytes;
  line = WindowBase + SbufRegion;

  // reader: two copies of the line in two epochs, then loads once both have drained; the
  // expected value follows the program's own stores over the loaded memory
  pc = traces[0].entry_pc;
  for (int k = 0; k < rounds; k++) begin
    for (int copy = 0; copy < 2; copy++) begin
      value[line] = 64'h5b00_0000_0000_0000 | (64'(k) << 16) | 64'(copy);
      sbuf_push(recs, KindStore, line, value[line], 0, pc);
      pc += 4;
      repeat (40) begin
        sbuf_push(recs, KindOther, 0, 0, 0, pc);
        pc += 4;
      end
    end
    repeat (300) begin
      sbuf_push(recs, KindOther, 0, 0, 0, pc);
      pc += 4;
    end
    for (int r = 0; r < loads; r++) begin
      if (alloc == "own" && r % 4 == 0) begin
        longint unsigned other;
        other = line + set_span * (1 + (k * 4 + r / 4) % 6);

        // the line in front of the other line first, so that a held lookahead result serves
        // the other line and its first beat, and with it the load behind, follows the AW by
        // a cycle (Store buffer lookup)
        sbuf_push(recs, KindStore, other - LineBytes, 64'h7b00_0000_0000_0000 | other, 0, pc);
        pc += 4;
        repeat (SbufOwnLead) begin
          sbuf_push(recs, KindOther, 0, 0, 0, pc);
          pc += 4;
        end
        sbuf_push(recs, KindStore, other, 64'h7c00_0000_0000_0000 | other, 0, pc);
        pc += 4;
        repeat ((k + r / 4) % 4) begin
          sbuf_push(recs, KindOther, 0, 0, 0, pc);
          pc += 4;
        end
      end
      sbuf_push(recs, KindLoad, line, 0, value[line], pc);
      pc += 4;
      repeat (r % 3) begin
        sbuf_push(recs, KindOther, 0, 0, 0, pc);
        pc += 4;
      end
    end
  end
  sbuf_install(0, recs);

  // writer of another pair: stores that walk six other lines of the set, or atomic adds on a
  // shared line of the set, which run one at a time over committed state, so each returns the
  // count of the adds before it
  if (alloc == "atomic") begin
    recs.delete();
    pc = traces[writer].entry_pc;
    for (int k = 0; k < 6 * rounds; k++) begin
      rec_t rec;
      rec = '{default: 0};
      rec.kind = KindAmo;
      rec.size = 3;
      rec.addr = IoSharedBase;
      rec.data = 1;
      rec.op = 6'b100000;
      rec.rd = 6;
      rec.rdval = k;
      rec.aux = k + 1;
      rec.pc = pc;
      recs.push_back(rec);
      pc += 4;
      repeat (2 + k % 3) begin
        sbuf_push(recs, KindOther, 0, 0, 0, pc);
        pc += 4;
      end
    end
    sbuf_install(writer, recs);
  end else if (writer != 0) begin
    longint unsigned base;
    recs.delete();
    base = WindowBase + WindowSize * writer + SbufRegion;
    pc   = traces[writer].entry_pc;
    for (int k = 0; k < 160 * rounds; k++) begin
      longint unsigned other;
      other = base + set_span * (1 + k % 6);
      sbuf_push(recs, KindStore, other, 64'h3d00_0000_0000_0000 | 64'(k), 0, pc);
      pc += 4;
      repeat (2 + k % 3) begin
        sbuf_push(recs, KindOther, 0, 0, 0, pc);
        pc += 4;
      end
    end
    sbuf_install(writer, recs);
  end
  for (int p = 0; p <= writer; p++) budget[p] = 32;
  if (alloc == "atomic") begin
    attach_io_models();
    io_watch = 1;
  end
  do_reset(5);
  @(posedge clk);
  configure();
  if (alloc == "atomic") io_configure();
  sbuf_watch = 1;
  start_cores();

  // reads of the line near an allocation in its set: a store accepted to another line of the
  // set, or the manager read that a shared atomic makes right after its allocation
  coincidences = 0;
  begin
    longint unsigned reads_at[$], allocs_at[$];
    int unsigned next;
    while (!programs_done()) begin
      @(posedge clk);
      if (core_req[0].ar_valid && core_rsp[0].ar_ready &&
          (longint'(core_req[0].ar.addr) >> LineOffW) == (line >> LineOffW))
        reads_at.push_back(cycle);
      if (alloc == "atomic") begin
        if (mgr_req.ar_valid && mgr_rsp.ar_ready && (mgr_req.ar.id >> MgrTrkW) == writer &&
            (longint'(mgr_req.ar.addr) >> LineOffW) == (IoSharedBase >> LineOffW))
          allocs_at.push_back(cycle);
      end else if (core_req[2*writer].aw_valid && core_rsp[2*writer].aw_ready) begin
        longint unsigned stored;
        stored = longint'(core_req[2*writer].aw.addr) >> LineOffW;
        if (set_of(stored) == set_of(line >> LineOffW) && stored != (line >> LineOffW))
          allocs_at.push_back(cycle);
      end
    end
    next = 0;
    foreach (reads_at[k]) begin
      while (next < allocs_at.size() && allocs_at[next] + SbufCoincidence < reads_at[k]) next++;
      if (next < allocs_at.size() && allocs_at[next] <= reads_at[k] + SbufCoincidence)
        coincidences++;
    end
    $display("%0d reads of the line and %0d allocations in its set", reads_at.size(),
             allocs_at.size());
  end
  wait_done();
  check_memory();
  read_counters();
  if (alloc == "atomic") begin
    refs[writer].io.final_check();
    io_check_shared_amo(writer);
  end
  $display("%0d reads of line 0x%0h within %0d cycles of an allocation in its set", coincidences,
           line, SbufCoincidence);
  if (coincidences < SbufCoincidencesMin)
    fail($sformatf(
         "test setup: only %0d reads met an allocation in the set, %0d wanted",
         coincidences,
         SbufCoincidencesMin
         ));
endtask

// every drained write of a pair's shared line leaves it as the program left it after one of its
// writes, never an earlier one (Atomics, Order)
typedef byte unsigned sbuf_line_t[LineBytes];

sbuf_line_t      sbuf_shared_images[NumPairs] [$];
longint unsigned sbuf_shared_index [NumPairs] [$];
sbuf_line_t      sbuf_shared_seen  [NumPairs];
int unsigned     sbuf_shared_at    [NumPairs];

function automatic longint unsigned sbuf_shared_line(int unsigned p);
  return IoSharedBase + LineBytes * p;
endfunction

function automatic void sbuf_shared_prepare(int unsigned p);
  sbuf_line_t image;
  longint unsigned base;
  base = sbuf_shared_line(p);
  for (int b = 0; b < LineBytes; b++) image[b] = memory.read_byte(base + b);
  sbuf_shared_seen[p] = image;
  sbuf_shared_images[p].delete();
  sbuf_shared_index[p].delete();
  sbuf_shared_images[p].push_back(image);
  sbuf_shared_index[p].push_back(0);
  sbuf_shared_at[p] = 0;
  for (int unsigned i = 0; i < traces[p].n; i++) begin
    rec_t rec;
    longint unsigned data;
    rec = traces[p].recs[i];
    if ((rec.addr >> LineOffW) != (base >> LineOffW)) continue;
    if (!(rec.kind == KindStore || rec.kind == KindAmo || (rec.kind == KindSc && rec.aux != 0)))
      continue;
    data = (rec.kind == KindAmo) ? rec.aux : rec.data;
    for (int b = 0; b < (1 << rec.size); b++) image[(rec.addr&(LineBytes-1))+b] = data[8*b+:8];
    sbuf_shared_images[p].push_back(image);
    sbuf_shared_index[p].push_back(i);
  end
endfunction

function automatic void sbuf_shared_burst(sbuf_burst_t burst);
  int unsigned owner;
  longint unsigned first;
  int found;
  if (burst.bytes.size() == 0) return;
  void'(burst.bytes.first(first));
  if (!is_shared(first)) return;
  owner = int'((first - IoSharedBase) / LineBytes);
  if (owner >= NumPairs || !pair_on[owner]) return;
  foreach (burst.bytes[a]) sbuf_shared_seen[owner][a&(LineBytes-1)] = burst.bytes[a];
  found = -1;
  for (int k = sbuf_shared_at[owner]; k < sbuf_shared_images[owner].size() && found < 0; k++)
  if (sbuf_shared_images[owner][k] == sbuf_shared_seen[owner]) found = k;
  sbuf_bursts_checked[owner]++;
  if (found < 0) begin
    string text;
    text = "";
    for (int b = 0; b < LineBytes; b += 8) begin
      longint unsigned word;
      word = 0;
      for (int w = 7; w >= 0; w--) word = (word << 8) | sbuf_shared_seen[owner][b+w];
      text = {text, $sformatf(" %016h", word)};
    end
    fail($sformatf(
         "pair %0d shared line 0x%0h after the write of pair %0d ending at cycle %0d matches no program state from write %0d (position %0d) on:%s",
         owner,
         sbuf_shared_line(
             owner
         ),
         burst.pair,
         burst.last_cycle,
         sbuf_shared_at[owner],
         sbuf_shared_index[owner][sbuf_shared_at[owner]],
         text
         ));
    return;
  end
  sbuf_shared_at[owner] = found;
endfunction

task automatic sbuf_atomic_drain_test();
  string others;
  if (!$value$plusargs("others=%s", others)) others = "io_amo_shared";
  select_pairs(others, NumPairs);
  program_of[0] = "io_amo_shared";
  for (int p = 0; p < NumPairs; p++) budget[p] = 128;
  io_prepare();
  for (int p = 0; p < NumPairs; p++) begin
    sbuf_bursts_checked[p] = 0;
    if (pair_on[p] && program_of[p] == "io_amo_shared") sbuf_shared_prepare(p);
  end
  sbuf_watch = 1;
  sbuf_check_shared = 1;
  io_start();
  io_finish();
  for (int p = 0; p < NumPairs; p++) begin
    if (!pair_on[p] || program_of[p] != "io_amo_shared") continue;
    io_check_shared_amo(p);
    $display(
        "pair %0d: %0d drained writes of its shared line checked, last at program state %0d of %0d",
        p, sbuf_bursts_checked[p], sbuf_shared_at[p], sbuf_shared_images[p].size() - 1);
    if (sbuf_bursts_checked[p] == 0)
      fail($sformatf("pair %0d: no write of its shared line reached the manager port", p));
    else if (sbuf_shared_at[p] != sbuf_shared_images[p].size() - 1)
      fail($sformatf(
           "pair %0d shared line ends at program state %0d of %0d",
           p,
           sbuf_shared_at[p],
           sbuf_shared_images[p].size() - 1
           ));
  end
endtask

// the conflict program reads most of its lines only after they drain, and on the large build
// no load met a flip in the fwd tag RAM while its line was live, so the fwd tag runs take the
// variant that reads every new line back at once
function automatic string tag_program(int unsigned target);
  return (target == InjTagFwd) ? "conflict_load" : "conflict";
endfunction

// a flipped tag: one bit is corrected and recorded, two roll back the owner of an open line or
// fence the owner of a committed one, and the other lines of the set are untouched (Errors, RAS
// registers)
task automatic sbuf_tag_ecc_test();
  int unsigned target, bit_pos;
  int owner;
  bit double_bit, done;
  string prog;
  ras_rec_t rec;
  owner = -1;
  if (!$value$plusargs("target=%d", target)) target = InjTagWr;
  if (!$value$plusargs("bit=%d", bit_pos)) bit_pos = 5;
  if (!$value$plusargs("prog=%s", prog)) prog = tag_program(target);
  double_bit = $test$plusargs("double");
  select_pairs(prog, NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 128;
  start_run();
  set_ras_policy(0, 1'b0, 16'hffff, 16'hffff);
  clear_marks();
  start_cores();
  while (ctrl_in[0].retired < 200) @(posedge clk);
  inject(inj_target_e'(target), 0, 1'b0, double_bit, bit_pos);
  wait_injected(4000, done);
  if (!done) finish_test();
  wait_record(SrcSbuf, 20000, rec);
  if (!double_bit) begin
    expect_record(rec, SrcSbuf, ErrSbufEcc, SevCorrected);
    wait_done();
    check_memory();
    read_counters();
    for (int p = 0; p < NumPairs; p++)
    if (pair_on[p] && refs[p].rollbacks != 0)
      fail($sformatf("pair %0d rolled back for a corrected tag", p));
    if (nmi != '0 || fault_n !== 1'b1) fail("NMI or fault_n raised for a corrected tag");
  end else if (rec.status[3:2] == SevUncorrected) begin
    int unsigned rolled;

    // an open line: its owner rolls back and every pair ends with its own image
    expect_record(rec, SrcSbuf, ErrSbufEcc, SevUncorrected);
    wait_done();
    check_memory();
    read_counters();
    rolled = 0;
    for (int p = 0; p < NumPairs; p++)
    if (pair_on[p] && refs[p].rollbacks != 0) begin
      owner = p;
      rolled++;
    end
    if (rolled != 1)
      fail($sformatf("%0d pairs rolled back for one uncorrectable tag of an open line", rolled));
    if (fault_fall != 0) fail("fault_no fell for an uncorrectable tag of an open line");
  end else begin
    logic [31:0] status;
    int unsigned fenced;

    // a committed line: its owner is fenced and the other pairs end with their own images
    expect_record(rec, SrcSbuf, ErrSbufEcc, SevFatal);
    repeat (64) @(posedge clk);
    fenced = 0;
    for (int p = 0; p < NumPairs; p++) begin
      u_apb.read(pair_reg(p, OffStatus), status);
      if (status[1]) begin
        owner = p;
        fenced++;
      end
    end
    if (fault_fall == 0) fail("an uncorrectable tag of a committed line left fault_no high");
    if (fenced != 1) begin
      fail($sformatf("%0d pairs fenced for one uncorrectable tag of a committed line", fenced));
      return;
    end
    if (nmi_rise[owner] == 0)
      fail($sformatf("no NMI for pair %0d, fenced for a committed line's tag", owner));
    pair_on[owner] = 0;
    wait_done();
    pair_on[owner] = 1;
    for (int p = 0; p < NumPairs; p++) if (p != owner) void'(refs[p].compare_image(memory));
  end
  $display("tag RAM %0d %s flip recorded with severity %0d for pair %0d", target,
           double_bit ? "double" : "single", rec.status[3:2], owner);
endtask

// reads of each set by the main cores since a tag flip was placed: new-line writes, for which
// the write lookup reads the set, and reads, for which fwd reads it. The flipped line is live
// until its drain is issued.
bit              tagwb_watch;
longint unsigned tagwb_reads    [ NumSets]         [$];
longint unsigned tagwb_drain_at [longint unsigned];
longint unsigned tagwb_last_line[NumPairs];

localparam longint unsigned TagwbNear = 4;

initial tagwb_watch = 0;

function automatic longint unsigned tagwb_set_of(longint unsigned addr);
  return (addr >> LineOffW) % NumSets;
endfunction

function automatic void tagwb_clear();
  for (int s = 0; s < NumSets; s++) tagwb_reads[s].delete();
  tagwb_drain_at.delete();
endfunction

function automatic int unsigned tagwb_live_reads(longint unsigned line);
  longint unsigned last_cycle, set;
  int unsigned reads;
  last_cycle = tagwb_drain_at.exists(line) ? tagwb_drain_at[line] : cycle;
  set = tagwb_set_of(line << LineOffW);
  reads = 0;
  foreach (tagwb_reads[set][k]) if (tagwb_reads[set][k] < last_cycle) reads++;
  return reads;
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    for (int p = 0; p < NumPairs; p++) tagwb_last_line[p] = '1;
  end else begin
    for (int p = 0; p < NumPairs; p++) begin
      longint unsigned addr;
      if (core_req[2*p].aw_valid && core_rsp[2*p].aw_ready) begin
        addr = longint'(core_req[2*p].aw.addr);
        if (tagwb_watch && !is_device(addr) && (addr >> LineOffW) != tagwb_last_line[p])
          tagwb_reads[tagwb_set_of(addr)].push_back(cycle);
        tagwb_last_line[p] = addr >> LineOffW;
      end
      if (core_req[2*p].ar_valid && core_rsp[2*p].ar_ready) begin
        addr = longint'(core_req[2*p].ar.addr);
        if (tagwb_watch && !is_device(addr)) tagwb_reads[tagwb_set_of(addr)].push_back(cycle);
      end
    end
    if (tagwb_watch && mgr_req.aw_valid && mgr_rsp.aw_ready && !tagwb_drain_at.exists(
            longint'(mgr_req.aw.addr) >> LineOffW
        ))
      tagwb_drain_at[longint'(mgr_req.aw.addr)>>LineOffW] = cycle;
  end
end

// single-bit tag upsets, one at a time, each recorded once when its set is first read and
// written back corrected, so the reads that follow record nothing more (Tag errors). Every
// pair of the conflict program allocates in the same set, so new lines of the set arrive
// close to the first read of a flipped tag.
task automatic sbuf_tag_writeback_test();
  int unsigned target, bit_pos, flips, placed, recorded, reads, reads_after;
  int unsigned near, near_total, quick_frees;
  longint unsigned count_before, start, first_at, set, line;
  string prog;
  logic [31:0] value;
  ras_rec_t rec;
  bit done;
  if (!$value$plusargs("target=%d", target)) target = InjTagWr;
  if (!$value$plusargs("bit=%d", bit_pos)) bit_pos = 5;
  if (!$value$plusargs("flips=%d", flips)) flips = 1;
  if (!$value$plusargs("prog=%s", prog)) prog = tag_program(target);
  select_pairs(prog, NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 128;
  start_run();
  set_ras_policy(0, 1'b0, 16'hffff, 16'hffff);
  clear_marks();
  start_cores();
  while (ctrl_in[0].retired < 200) @(posedge clk);

  placed = 0;
  recorded = 0;
  reads_after = 0;
  near_total = 0;
  quick_frees = 0;
  while (placed < flips && !programs_done()) begin
    u_apb.write(rec_reg(SrcSbuf, OffErrStatus), 32'h3);
    u_apb.read(rec_reg(SrcSbuf, OffErrCount), value);
    count_before = value[15:0];
    inject(inj_target_e'(target), 0, 1'b0, 1'b0, (bit_pos + 7 * placed) % 34);
    wait_injected(4000, done);
    if (!done) break;
    placed++;
    tagwb_clear();
    tagwb_watch = 1;

    // a flip whose line is freed before any read of its set is never recorded
    start = cycle;
    value = '0;
    while (!value[0] && cycle - start < 2000 && !programs_done()) begin
      repeat (4) @(posedge clk);
      u_apb.read(rec_reg(SrcSbuf, OffErrStatus), value);
    end
    if (!value[0]) begin
      tagwb_watch = 0;
      $display("[%0d] flip %0d was not recorded in %0d cycles", cycle, placed, cycle - start);
      continue;
    end
    read_record(SrcSbuf, rec);
    expect_record(rec, SrcSbuf, ErrSbufEcc, SevCorrected);
    recorded++;
    first_at = stamp_cycle(rec.stamp);
    set = tagwb_set_of(rec.addr);
    line = rec.addr >> LineOffW;

    // later reads of the set while the line lives add nothing
    repeat (300) @(posedge clk);
    tagwb_watch = 0;
    reads = tagwb_live_reads(line);
    if (reads > 1) reads_after += reads - 1;

    // new lines of the set close to the first record, and a drain of the line soon after it,
    // are the neighbours a write-back can meet
    near = 0;
    foreach (tagwb_reads[set][k])
    if (tagwb_reads[set][k] + TagwbNear >= first_at && tagwb_reads[set][k] <= first_at + TagwbNear)
      near++;
    near_total += near;
    if (tagwb_drain_at.exists(line) && tagwb_drain_at[line] <= first_at + 4 * TagwbNear)
      quick_frees++;
    read_record(SrcSbuf, rec);
    $display(
        "flip %0d in set %0d, line 0x%0h: %0d reads of the set while the line was live since the flip, %0d of them within %0d cycles of the first record",
        placed, set, line << LineOffW, reads, near, TagwbNear);
    if (rec.count[15:0] != count_before + 1 || rec.status[1])
      fail($sformatf(
           "flip %0d: ERR_COUNT went from %0d to %0d with overflow %0b over %0d reads of set %0d, where one upset is recorded once",
           placed,
           count_before,
           rec.count[15:0],
           rec.status[1],
           reads,
           set
           ));
  end
  wait_done();
  check_memory();
  read_counters();
  for (int p = 0; p < NumPairs; p++)
    if (pair_on[p] && refs[p].rollbacks != 0)
      fail($sformatf("pair %0d rolled back for a corrected tag", p));
  if (nmi != '0 || fault_n !== 1'b1) fail("NMI or fault_n raised for a corrected tag");
  $display("tag RAM %0d: %0d flips placed, %0d recorded, %0d reads of their sets after the first",
           target, placed, recorded, reads_after);
  $display(
      "%0d new lines or reads of the sets within %0d cycles of a first record, %0d lines drained within %0d cycles of it",
      near_total, TagwbNear, quick_frees, 4 * TagwbNear);
  if (recorded == 0) fail("test setup: no flip was recorded");
  if (reads_after == 0) fail("test setup: no flipped set was read again while its line was live");
endtask
