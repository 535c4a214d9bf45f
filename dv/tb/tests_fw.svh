// firewall changes while the pair's manager issues wait at the port

localparam int unsigned FwLeadSteps = 20;
localparam int unsigned FwLines = 40;
localparam int unsigned FwLateBeats = 13;
localparam int unsigned FwDomainStep = 8;
localparam longint unsigned FwLoadOffset = 64'h30000;
localparam longint unsigned FwSpareOffset = 64'h38000;
localparam longint unsigned FwStoreOffset = 64'h40000;

typedef struct {
  longint unsigned base;
  longint unsigned limit;
  logic [15:0]     allow;
  bit              en;
} fw_entry_t;

typedef struct {
  fw_entry_t   region[NumRegions];
  int unsigned domain[NumPairs];
} fw_view_t;

typedef struct {
  int unsigned     pair;
  longint unsigned addr;
} fw_burst_t;

// region table and domains, now and one and two cycles back
fw_view_t        fw_now;
fw_view_t        fw_q1;
fw_view_t        fw_q2;
bit              fw_ar_wait_q;
bit              fw_aw_wait_q;

bit              fw_watch;
int unsigned     fw_pair;
bit              fw_armed;
longint unsigned fw_change_edge;
string           fw_hold_kind;
int unsigned     fw_hold_after;
bit              fw_hold_armed;
longint unsigned fw_issue_checks;

// issues of the watched pair by 16-byte beat (reads) and by line (writes)
int unsigned     fw_ar_issued    [longint unsigned];
int unsigned     fw_aw_issued    [longint unsigned];
int unsigned     fw_ar_total;
int unsigned     fw_aw_total;
longint unsigned fw_late_beats;
fw_burst_t       fw_bursts       [$];

// reads of the watched pair's main core (0) and checker (1) by id, and their answers
longint unsigned fw_core_reads   [2]                [int unsigned];
axi_resp_e       fw_answers      [2]                [longint unsigned];
int unsigned     fw_accepted     [2];
byte unsigned    fw_initial      [longint unsigned];

bit              fw_trace;

initial fw_watch = 0;
initial fw_trace = $test$plusargs("fw_trace");

function automatic fw_view_t fw_reset_view();
  fw_view_t view;
  for (int r = 0; r < NumRegions; r++) begin
    view.region[r].base  = 0;
    view.region[r].limit = 0;
    view.region[r].allow = '0;
    view.region[r].en    = 0;
  end
  for (int p = 0; p < NumPairs; p++) view.domain[p] = p;
  return view;
endfunction

function automatic bit fw_allows(fw_view_t view, int unsigned pair, longint unsigned addr);
  longint unsigned page;
  page = addr >> 12;
  for (int r = 0; r < NumRegions; r++)
  if (view.region[r].en && page >= view.region[r].base && page <= view.region[r].limit)
    return view.region[r].allow[view.domain[pair]];
  return 0;
endfunction

function automatic void fw_apply_write(int unsigned offset, logic [31:0] data);
  if (offset >= 'h400 && offset < 'h400 + 16 * NumRegions) begin
    int unsigned r;
    r = (offset - 'h400) >> 4;
    case (offset & 'hc)
      'h0: fw_now.region[r].base = data[27:0];
      'h4: fw_now.region[r].limit = data[27:0];
      'h8: fw_now.region[r].allow = data[15:0];
      default: fw_now.region[r].en = data[0];
    endcase
  end else if (offset >= 'h100 && offset < 'h100 + 'h40 * NumPairs && (offset & 'h3f) == 0) begin
    fw_now.domain[(offset-'h100)>>6] = data[7:4];
  end
endfunction

function automatic void fw_check_issue(string kind, mgr_id_t id, addr_t addr);
  int unsigned pair;
  pair = int'(id >> MgrTrkW);
  fw_issue_checks++;
  if (pair >= NumPairs) fail($sformatf("manager %s id 0x%0h names no pair", kind, id));
  else if (!fw_allows(fw_q2, pair, longint'(addr)))
    fail($sformatf(
         "manager %s of 0x%0h for pair %0d first offered although the region table of two cycles before refuses it",
         kind,
         addr,
         pair
         ));
endfunction

function automatic void fw_raise_hold();
  int unsigned issued;
  issued = (fw_hold_kind inside {"ar", "r"}) ? fw_ar_total : fw_aw_total;
  if (!fw_hold_armed || issued < fw_hold_after) return;
  if (fw_hold_kind == "ar") mgr_hold_reads = 1;
  else if (fw_hold_kind == "r") mgr_hold_r = 1;
  else if (fw_hold_kind == "aw") mgr_hold_aw = 1;
  else mgr_hold_w = 1;
  fw_hold_armed = 0;
  $display("[%0d] manager %s held after %0d issues of pair %0d", cycle, fw_hold_kind, issued,
           fw_pair);
endfunction

function automatic void fw_track();
  if (fw_trace && mgr_rsp.r_valid && mgr_req.r_ready)
    $display("[%0d] manager R id 0x%0h %s", cycle, mgr_rsp.r.id, mgr_rsp.r.resp.name());
  if (mgr_req.ar_valid && mgr_rsp.ar_ready && int'(mgr_req.ar.id >> MgrTrkW) == fw_pair) begin
    longint unsigned key;
    key = longint'(mgr_req.ar.addr) >> 4;
    fw_ar_issued[key] = fw_ar_issued.exists(key) ? fw_ar_issued[key] + 1 : 1;
    fw_ar_total++;
  end
  if (mgr_req.aw_valid && mgr_rsp.aw_ready) begin
    fw_burst_t burst;
    burst.pair = int'(mgr_req.aw.id >> MgrTrkW);
    burst.addr = longint'(mgr_req.aw.addr);
    fw_bursts.push_back(burst);
    if (burst.pair == fw_pair) begin
      longint unsigned key;
      key = burst.addr >> LineOffW;
      fw_aw_issued[key] = fw_aw_issued.exists(key) ? fw_aw_issued[key] + 1 : 1;
      fw_aw_total++;
    end
  end

  // beats written after the change for bursts that the new table refuses
  if (mgr_req.w_valid && mgr_rsp.w_ready && fw_bursts.size() > 0) begin
    if (fw_bursts[0].pair == fw_pair && fw_change_edge != 0 && cycle > fw_change_edge && !fw_allows(
            fw_now, fw_pair, fw_bursts[0].addr
        ))
      fw_late_beats++;
    if (mgr_req.w.last) void'(fw_bursts.pop_front());
  end

  for (int k = 0; k < 2; k++) begin
    int unsigned c;
    c = 2 * fw_pair + k;
    if (core_req[c].ar_valid && core_rsp[c].ar_ready) begin
      fw_core_reads[k][int'(core_req[c].ar.id)] = longint'(core_req[c].ar.addr) >> 4;
      fw_accepted[k]++;
      if (fw_trace)
        $display(
            "[%0d] core %0d read id %0d at 0x%0h accepted",
            cycle,
            c,
            core_req[c].ar.id,
            core_req[c].ar.addr
        );
    end
    if (core_rsp[c].r_valid && core_req[c].r_ready && core_rsp[c].r.last && fw_core_reads[k].exists(
            int'(core_rsp[c].r.id)
        )) begin
      fw_answers[k][fw_core_reads[k][int'(core_rsp[c].r.id)]] = core_rsp[c].r.resp;
      if (fw_trace)
        $display(
            "[%0d] core %0d read id %0d at 0x%0h answered %s",
            cycle,
            c,
            core_rsp[c].r.id,
            fw_core_reads[k][int'(core_rsp[c].r.id)] << 4,
            core_rsp[c].r.resp.name()
        );
      fw_core_reads[k].delete(int'(core_rsp[c].r.id));
    end
  end
  fw_raise_hold();
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    fw_now = fw_reset_view();
    fw_q1 = fw_now;
    fw_q2 = fw_now;
    fw_ar_wait_q = 0;
    fw_aw_wait_q = 0;
    fw_bursts.delete();
    for (int k = 0; k < 2; k++) fw_core_reads[k].delete();
  end else begin
    if (fw_watch && mgr_req.ar_valid && !fw_ar_wait_q) begin
      fw_check_issue("read", mgr_req.ar.id, mgr_req.ar.addr);
      if (fw_trace)
        $display(
            "[%0d] manager AR id 0x%0h at 0x%0h offered", cycle, mgr_req.ar.id, mgr_req.ar.addr
        );
    end
    if (fw_watch && mgr_req.aw_valid && !fw_aw_wait_q)
      fw_check_issue("write", mgr_req.aw.id, mgr_req.aw.addr);
    fw_ar_wait_q = mgr_req.ar_valid && !mgr_rsp.ar_ready;
    fw_aw_wait_q = mgr_req.aw_valid && !mgr_rsp.aw_ready;
    if (fw_watch) fw_track();

    // a write takes effect at the end of its access phase
    fw_q2 = fw_q1;
    fw_q1 = fw_now;
    if (apb_req.psel && apb_req.penable && apb_rsp.pready && apb_req.pwrite && !apb_rsp.pslverr)
    begin
      fw_apply_write(int'(apb_req.paddr), apb_req.pwdata);
      if (fw_armed) begin
        fw_change_edge = cycle;
        fw_armed = 0;
      end
    end
  end
end

function automatic void fw_start(int unsigned pair, string kind);
  fw_pair = pair;
  fw_hold_kind = kind;
  fw_hold_armed = 1;
  fw_change_edge = 0;
  fw_armed = 0;
  fw_issue_checks = 0;
  fw_late_beats = 0;
  fw_ar_total = 0;
  fw_aw_total = 0;
  fw_ar_issued.delete();
  fw_aw_issued.delete();
  for (int k = 0; k < 2; k++) begin
    fw_accepted[k] = 0;
    fw_answers[k].delete();
  end
  fw_watch = 1;
endfunction

// twenty steps, a device read that must open its epoch, then loads of lines never written,
// every third on the spare page and the others in the pair's window
function automatic void fw_build_reads(int unsigned pair, int unsigned loads, bit device,
                                       ref longint unsigned keys[$]);
  int unsigned n;
  int unsigned first_load;
  first_load = FwLeadSteps + (device ? 1 : 0);
  n = first_load + loads;
  traces[pair].recs = new[n];
  traces[pair].n = n;
  for (int unsigned i = 0; i < n; i++) begin
    rec_t step;
    step = '{default: 0};
    step.pc = traces[pair].entry_pc + 4 * i;
    if (device && i == FwLeadSteps) begin
      step.kind  = KindLoad;
      step.rd    = 5;
      step.size  = 3;
      step.addr  = window_of(pair) + DevOffset + 64'h10;
      step.rdval = 64'h0dec_0000_0000_0000 | step.addr;
      keys.push_back(step.addr >> 4);
    end else if (i >= first_load) begin
      int unsigned k;
      k = i - first_load;
      step.kind = KindLoad;
      step.rd = 7;
      step.size = 3;
      step.addr = window_of(pair) + ((k % 3 == 2) ? FwSpareOffset : FwLoadOffset) + LineBytes * k;
      for (int b = 7; b >= 0; b--) step.rdval = (step.rdval << 8) | memory.read_byte(step.addr + b);
      keys.push_back(step.addr >> 4);
    end
    traces[pair].recs[i] = step;
  end
  traces[pair].end_pc = traces[pair].entry_pc + 4 * n;
  refs[pair] = new(pair, traces[pair], WindowBase + WindowSize * pair, WindowSize);
endfunction

// whole lines of eight stores each, alternately in the pair's window and on the spare page
function automatic void fw_build_lines(int unsigned pair, ref longint unsigned lines[$]);
  int unsigned n;
  int unsigned per_line;
  per_line = LineBytes / 8;
  n = FwLines * per_line;
  traces[pair].recs = new[n];
  traces[pair].n = n;
  for (int unsigned k = 0; k < FwLines; k++)
  lines.push_back(window_of(pair
                  ) + ((k % 2) ? FwSpareOffset : FwStoreOffset) + LineBytes * (k / 2));
  for (int unsigned i = 0; i < n; i++) begin
    rec_t step;
    step = '{default: 0};
    step.pc = traces[pair].entry_pc + 4 * i;
    step.kind = KindStore;
    step.size = 3;
    step.addr = lines[i/per_line] + 8 * (i % per_line);
    step.data = 64'hf00d_0000_0000_0000 | step.addr;
    traces[pair].recs[i] = step;
  end
  traces[pair].end_pc = traces[pair].entry_pc + 4 * n;
  refs[pair] = new(pair, traces[pair], WindowBase + WindowSize * pair, WindowSize);
endfunction

// the pair's window moves to region 2N, and the region it had covers the spare page for
// both the pair's domain and the one it may change to
task automatic fw_regions(int unsigned pair);
  int unsigned spare;
  spare = dev_regions ? NumPairs + pair : pair;
  io_region_write(2 * NumPairs, window_of(pair), window_of(pair) + WindowSize - 1, 16'(1) << pair,
                  3'b001);
  io_region_write(spare, window_of(pair) + FwSpareOffset, window_of(pair) + FwSpareOffset + 64'hfff,
                  (16'(1) << pair) | (16'(1) << (pair + FwDomainStep)), 3'b001);
endtask

task automatic fw_change(int unsigned pair, bit by_domain);
  fw_armed = 1;
  if (by_domain) begin
    $display("[%0d] pair %0d moves to domain %0d", cycle, pair, pair + FwDomainStep);
    u_apb.write(pair_reg(pair, OffCtrl), 32'h1 | (32'(pair + FwDomainStep) << 4));
  end else begin
    $display("[%0d] pair %0d loses the allow bit of its window%s", cycle, pair,
             dev_regions ? " and of its device window" : "");
    u_apb.write(RegFwBase + ApbAddrW'(16 * 2 * NumPairs + 8), 32'h0);
    if (dev_regions) u_apb.write(RegFwBase + ApbAddrW'(16 * pair + 8), 32'h0);
  end
  @(posedge clk);
  if (fw_change_edge == 0) fail("the change was not seen on APB");
  $display("[%0d] the change holds from the cycle after edge %0d", cycle, fw_change_edge);
endtask

// an AR waits at the port, or with R held some accepted reads of the pair are not yet issued
function automatic bit fw_reads_wait(bit hold_r);
  if (hold_r) return fw_accepted[0] > fw_ar_total;
  return mgr_req.ar_valid && !mgr_rsp.ar_ready;
endfunction

task automatic fw_start_others(int unsigned pair);
  for (int p = 0; p < NumPairs; p++) begin
    if (p == pair || !pair_on[p]) continue;
    core_run[2*p]   = 1;
    core_run[2*p+1] = 1;
  end
endtask

// the firewall record holds one of the refused accesses, with overflow when there were more
task automatic fw_check_record(int unsigned pair, longint unsigned refused[$], bit by_line);
  ras_rec_t rec;
  bit found;
  read_record(7 * pair + SrcFirewall, rec);
  expect_record(rec, 7 * pair + SrcFirewall, ErrFirewall, SevUncorrected);
  found = 0;
  foreach (refused[k])
    if (by_line ? (rec.addr >> LineOffW) == (refused[k] >> LineOffW) : rec.addr == refused[k])
      found = 1;
  if (!found)
    fail($sformatf(
         "pair %0d firewall record address 0x%0h is none of the %0d refused %s",
         pair,
         rec.addr,
         refused.size(),
         by_line ? "lines" : "reads"
         ));
  if (rec.status[1] != (refused.size() > 1))
    fail($sformatf(
         "pair %0d firewall record overflow %0b after %0d refusals",
         pair,
         rec.status[1],
         refused.size()
         ));
endtask

task automatic fw_expect_empty(int unsigned source);
  ras_rec_t rec;
  read_record(source, rec);
  if (rec.status[0])
    fail($sformatf(
         "record %0d holds kind %0d (%s) at 0x%0h, expected none",
         source,
         rec.status[8:4],
         kind_name(
             rec.status[8:4]
         ),
         rec.addr
         ));
endtask

task automatic fw_check_others(int unsigned pair);
  for (int p = 0; p < NumPairs; p++) begin
    if (!pair_on[p]) continue;
    if (p != pair) fw_expect_empty(7 * p + SrcFirewall);
    fw_expect_empty(7 * p + SrcMgr);
    cover_expect_running(p);
  end
  if (fw_issue_checks == 0) fail("no manager issue was checked against the region table");
endtask

// an issued read is answered OKAY to both cores, a refused one SLVERR, and only a read that the
// table now refuses may stay unissued
function automatic void fw_check_reads(int unsigned pair, longint unsigned keys[$],
                                       ref longint unsigned refused[$]);
  foreach (keys[k]) begin
    longint unsigned addr;
    int unsigned issued;
    axi_resp_e want;
    addr   = keys[k] << 4;
    issued = fw_ar_issued.exists(keys[k]) ? fw_ar_issued[keys[k]] : 0;
    want   = (issued != 0) ? RespOkay : RespSlvErr;
    if (issued > 1) fail($sformatf("pair %0d read of 0x%0h issued %0d times", pair, addr, issued));
    if (issued == 0) begin
      refused.push_back(addr);
      if (fw_allows(fw_now, pair, addr))
        fail($sformatf("pair %0d read of 0x%0h is allowed but was never issued", pair, addr));
    end
    for (int j = 0; j < 2; j++) begin
      if (!fw_answers[j].exists(keys[k]))
        fail($sformatf("core %0d got no answer to its read of 0x%0h", 2 * pair + j, addr));
      else if (fw_answers[j][keys[k]] != want)
        fail($sformatf(
             "core %0d read of 0x%0h answered %s, expected %s (%0d issues)",
             2 * pair + j,
             addr,
             fw_answers[j][keys[k]].name(),
             want.name(),
             issued
             ));
    end
  end
endfunction

// a line issued before the change is written whole, a refused one leaves memory as it was
function automatic void fw_check_lines(int unsigned pair, longint unsigned lines[$],
                                       ref longint unsigned refused[$]);
  foreach (lines[k]) begin
    int unsigned issued;
    int unsigned bad;
    issued = fw_aw_issued.exists(lines[k] >> LineOffW) ? fw_aw_issued[lines[k]>>LineOffW] : 0;
    if (issued > 1) fail($sformatf("pair %0d line 0x%0h issued %0d times", pair, lines[k], issued));
    if (issued == 0) begin
      refused.push_back(lines[k]);
      if (fw_allows(fw_now, pair, lines[k]))
        fail($sformatf("pair %0d line 0x%0h is allowed but was never issued", pair, lines[k]));
    end
    bad = 0;
    for (int unsigned b = 0; b < LineBytes; b++) begin
      longint unsigned a;
      byte unsigned want;
      a = lines[k] + b;
      want = (issued != 0) ? refs[pair].final_image[a] : fw_initial[a];
      if (memory.read_byte(a) != want) bad++;
    end
    if (bad != 0)
      fail($sformatf(
           "pair %0d %s line 0x%0h: %0d bytes differ from the %s",
           pair,
           (issued != 0) ? "issued" : "refused",
           lines[k],
           bad,
           (issued != 0) ? "reference model" : "memory before the run"
           ));
  end
endfunction

// reads of the pair wait behind an AR held by the manager, for read credits, or for a tracker
// while R is held, and the firewall changes before the manager resumes
task automatic fw_read_run(bit by_domain);
  int unsigned pair;
  int unsigned credits;
  longint unsigned keys[$];
  longint unsigned refused[$];
  longint unsigned dev_index;
  longint unsigned start;
  longint unsigned taken_at;
  int unsigned taken;
  int unsigned loads;
  int unsigned device;
  bit hold_r;
  string others;
  pair   = first_pair_arg();
  hold_r = $test$plusargs("hold_r");
  if (!$value$plusargs("others=%s", others)) others = "stream";
  if (!$value$plusargs("credits=%d", credits)) credits = 8;
  if (!$value$plusargs("loads=%d", loads)) loads = 12;
  if (!$value$plusargs("device=%d", device)) device = 1;
  if (!$value$plusargs("accept=%d", fw_hold_after)) fw_hold_after = 0;
  select_pairs("stream", NumPairs);
  budget[pair] = 4096;
  dev_regions = 1;
  read_slots = 14;
  lookahead = 16;
  load_programs();
  fw_build_reads(pair, loads, device != 0, keys);

  // the other pairs can instead load from their own windows, to take read trackers first
  if (others == "reads") begin
    for (int p = 0; p < NumPairs; p++) begin
      longint unsigned unused[$];
      if (p == pair) continue;
      budget[p] = 4096;
      fw_build_reads(p, loads, 0, unused);
    end
  end
  attach_io_models();
  io_watch = 1;
  for (int unsigned i = FwLeadSteps; i < traces[pair].n; i++)
    expect_slverr_index[pair].push_back(i);

  // without a device read no epoch has to end in front of the loads
  dev_index = (device != 0) ? FwLeadSteps : 0;
  if (device != 0) refs[pair].io.allow_error[dev_index] = 1;
  do_reset(5);
  @(posedge clk);
  configure();
  fw_regions(pair);
  for (int p = 0; p < NumPairs; p++)
    if (p == pair || others == "reads") u_apb.write(pair_reg(p, OffCredits), credits);
  set_ras_policy(pair, 1'b0, 16'hffff, 16'hffff);
  clear_marks();
  if (!hold_r) mgr_lat_max = 4000;
  fw_start(pair, hold_r ? "r" : "ar");
  if (others == "reads") begin
    fw_start_others(pair);
    start = cycle;
    taken = 0;
    taken_at = cycle;
    while (cycle - taken_at < 300 && cycle - start < 20000) begin
      @(posedge clk);
      if (u_mem.reads_out != taken) begin
        taken = u_mem.reads_out;
        taken_at = cycle;
      end
    end
    $display("[%0d] the other pairs hold %0d manager reads", cycle, u_mem.reads_out);
  end
  core_run[2*pair] = 1;
  core_run[2*pair+1] = 1;

  // reads of the pair inside the block
  start = cycle;
  taken = 0;
  taken_at = cycle;
  while (!(cycle - taken_at > 300 && refs[pair].horizon >= dev_index && fw_reads_wait(
      hold_r
  )) && cycle - start < 20000) begin
    @(posedge clk);
    if (fw_accepted[0] != taken) begin
      taken = fw_accepted[0];
      taken_at = cycle;
    end
  end
  if (others != "reads") fw_start_others(pair);
  repeat (200) @(posedge clk);
  $display(
      "[%0d] pair %0d: %0d of %0d reads accepted, %0d issued, credits %0d, AR %0b/%0b of pair %0d at 0x%0h, %0d manager reads out",
      cycle, pair, fw_accepted[0], keys.size(), fw_ar_total, credits, mgr_req.ar_valid,
      mgr_rsp.ar_ready, int'(mgr_req.ar.id >> MgrTrkW), mgr_req.ar.addr, u_mem.reads_out);
  if (fw_accepted[0] < 2 || refs[pair].horizon < dev_index || !fw_reads_wait(hold_r)) begin
    fail("test setup: the pair's reads do not wait at the manager port");
    return;
  end

  fw_change(pair, by_domain);
  repeat (20) @(posedge clk);
  mgr_lat_max = 4;
  mgr_hold_reads = 0;
  mgr_hold_r = 0;

  start = cycle;
  while ((fw_answers[0].size() < keys.size() || fw_answers[1].size() < keys.size()) &&
         cycle - start < 20000)
    @(posedge clk);

  // a refused device read never reaches the port, so the device and i/o models lose it
  if (device != 0 && !fw_ar_issued.exists(keys[0])) begin
    refs[pair].dev_reads.delete();
    refs[pair].io.dev_reads.delete();
  end
  io_finish();
  fw_check_reads(pair, keys, refused);
  $display("pair %0d: %0d reads issued, %0d refused", pair, keys.size() - refused.size(),
           refused.size());
  if (refused.size() == 0) fail("test setup: no read of the pair waited through the change");
  else fw_check_record(pair, refused, 0);
  fw_check_others(pair);
endtask

// committed lines of the pair wait while the manager holds AW or W ready low and the firewall
// changes, and at most 13 beats of bursts checked before the change are written after it
task automatic fw_write_run(bit by_domain);
  int unsigned pair;
  longint unsigned lines[$];
  longint unsigned refused[$];
  logic [31:0] status;
  logic [31:0] last;
  longint unsigned start;
  string hold;
  pair = first_pair_arg();
  if (!$value$plusargs("hold=%s", hold)) hold = "w";
  if (!$value$plusargs("accept=%d", fw_hold_after)) fw_hold_after = 1;
  if (hold != "aw" && hold != "w") begin
    fail($sformatf("+hold=%s names no write channel", hold));
    return;
  end
  select_pairs("stream", NumPairs);
  budget[pair] = 4096;
  load_programs();
  fw_build_lines(pair, lines);
  fw_initial.delete();
  foreach (lines[k])
    for (int unsigned b = 0; b < LineBytes; b++)
      fw_initial[lines[k]+b] = memory.read_byte(lines[k] + b);
  do_reset(5);
  @(posedge clk);
  configure();
  fw_regions(pair);
  set_ras_policy(pair, 1'b0, 16'hffff, 16'hffff);
  clear_marks();
  fw_start(pair, hold);
  core_run[2*pair] = 1;
  core_run[2*pair+1] = 1;

  // every store is committed and the drain holds what is left of the pair's lines
  start = cycle;
  while (refs[pair].horizon < traces[pair].n && cycle - start < 40000) @(posedge clk);
  last = 32'hffff_ffff;
  do begin
    status = last;
    repeat (200) @(posedge clk);
    u_apb.read(pair_reg(pair, OffStatus), last);
  end while (last[26:16] != status[26:16] && cycle - start < 60000);
  for (int k = 0; k < marker_at[2*pair].size(); k++)
    if (marker_at[2*pair][k] > 0 && marker_at[2*pair][k] < traces[pair].n &&
      marker_at[2*pair][k] % (LineBytes / 8) != 0)
      fail($sformatf(
           "test setup: an epoch ends at count %0d inside a line's stores", marker_at[2*pair][k]));
  fw_start_others(pair);
  repeat (200) @(posedge clk);
  u_apb.read(pair_reg(pair, OffStatus), status);
  $display(
      "[%0d] pair %0d holds %0d lines, %0d issued, AW %0b/%0b W %0b/%0b, %0d bursts wait for W beats",
      cycle, pair, status[26:16], fw_aw_total, mgr_req.aw_valid, mgr_rsp.aw_ready, mgr_req.w_valid,
      mgr_rsp.w_ready, fw_bursts.size());
  if (status[26:16] == 0) begin
    fail("test setup: no line of the pair waits for the drain");
    return;
  end

  fw_change(pair, by_domain);
  repeat (20) @(posedge clk);
  mgr_hold_aw = 0;
  mgr_hold_w  = 0;
  cover_wait_lines_empty(pair, 20000);
  wait_done();
  read_counters();
  for (int p = 0; p < NumPairs; p++) begin
    if (p == pair || !pair_on[p]) continue;
    void'(refs[p].compare_image(memory));
    void'(refs[p].check_irq_log(memory));
    devices.check_done(p);
  end
  fw_check_lines(pair, lines, refused);
  $display("pair %0d: %0d lines issued, %0d refused, %0d beats written after the change", pair,
           lines.size() - refused.size(), refused.size(), fw_late_beats);
  if (fw_late_beats > FwLateBeats)
    fail($sformatf(
         "pair %0d wrote %0d beats of refused bursts after the change, at most %0d allowed",
         pair,
         fw_late_beats,
         FwLateBeats
         ));
  if (refused.size() == 0) fail("test setup: no line of the pair waited through the change");
  else fw_check_record(pair, refused, 1);
  fw_check_others(pair);
endtask

task automatic fw_read_held_test();
  fw_read_run(0);
endtask

task automatic fw_write_held_test();
  fw_write_run(0);
endtask

task automatic fw_domain_change_test();
  string side;
  if (!$value$plusargs("side=%s", side)) side = "read";
  if (side == "read") fw_read_run(1);
  else if (side == "write") fw_write_run(1);
  else fail($sformatf("+side=%s is neither read nor write", side));
endtask
