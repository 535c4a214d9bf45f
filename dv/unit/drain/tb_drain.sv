`timescale 1ns / 1ps

module tb_drain;
  import eb_pkg::*;

  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned MaskWord = LineW / EccDataW;
  localparam int unsigned Window = 10000;

  // record states
  localparam int StQueued = 0;
  localparam int StPicked = 1;
  localparam int StArrived = 2;
  localparam int StIssued = 3;
  localparam int StData = 4;
  localparam int StAnswered = 5;
  localparam int StDone = 6;

  typedef struct {
    int                    pair;
    bit                    dev;
    bit                    pass;
    int                    state;
    longint unsigned       addr;
    int                    len;
    int                    size;
    int                    first;
    int                    last;
    int                    line_idx;
    int                    tag;
    int                    b_resp;
    logic [3:0][DataW-1:0] beat_data;
    logic [3:0][StrbW-1:0] beat_strb;
    logic [LineW-1:0]      line_data;
    logic [LineBytes-1:0]  line_mask;
    logic [MaskWord:0]     uncorr;
    bit                    skip;
  } wr_rec_t;

  typedef struct {
    int              src;
    int              pair;
    int              tag;
    bit              pass;
    int              state;
    longint unsigned addr;
    int              len;
    int              sent;
    int              rcvd;
  } rd_rec_t;

  typedef struct {
    int rec;
    int due;
  } pend_t;

  typedef struct {
    int id;
    int rec;
    int due;
    int beat;
  } rpend_t;

  // phase knobs
  typedef struct {
    int pick_ready;
    int aw_ready;
    int w_ready;
    int ar_ready;
    int b_delay;
    int r_delay;
    int b_err;
    int r_err;
    int line_rate;
    int line_backlog;
    int len_mode;
    int read_rate;
    int dwr_rate;
    int ird_rate;
    int deny;
    int sb_latency;
    int uncorr;
  } knobs_t;

  logic                                      clk;
  logic                                      rst_n;
  // the ready register leaves reset a cycle ahead, as behind the block's reset synchronizer
  logic                                      early_rst_n;

  mgr_req_t                                  mgr_req;
  mgr_rsp_t                                  mgr_rsp;
  pair_cfg_t   [NumPairs-1:0]                cfg;
  fw_table_t                                 fw;
  logic        [NumPairs-1:0]                favour;
  logic        [NumPairs-1:0]                cand_valid;
  drain_cand_t [NumPairs-1:0]                cand;
  logic                                      pick_valid;
  pair_t                                     pick;
  logic                                      pick_ready;
  logic                                      line_valid;
  drain_line_t                               line;
  logic                                      line_ready;
  logic                                      free_valid;
  line_idx_t                                 free_idx;
  logic        [NumPairs-1:0]                dwr_valid;
  mwr_req_t    [NumPairs-1:0]                dwr;
  logic        [NumPairs-1:0]                dwr_ready;
  logic        [NumPairs-1:0]                dwr_rsp_valid;
  mwr_rsp_t                                  dwr_rsp;
  logic        [NumPairs-1:0]                frd_valid;
  mrd_req_t    [NumPairs-1:0]                frd;
  logic        [NumPairs-1:0]                frd_ready;
  logic                                      frd_rsp_valid;
  pair_t                                     frd_rsp_pair;
  mrd_rsp_t                                  frd_rsp;
  logic                                      frd_rsp_deny;
  logic        [NumPairs-1:0]                ird_valid;
  mrd_req_t    [NumPairs-1:0]                ird;
  logic        [NumPairs-1:0]                ird_ready;
  logic                                      ird_rsp_valid;
  pair_t                                     ird_rsp_pair;
  mrd_rsp_t                                  ird_rsp;
  logic                                      ird_rsp_deny;
  logic        [NumPairs-1:0][DrainIncW-1:0] drained;
  err_evt_t                                  err;

  eb_drain dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .early_rst_ni   (early_rst_n),
      .mgr_req_o      (mgr_req),
      .mgr_rsp_i      (mgr_rsp),
      .cfg_i          (cfg),
      .fw_i           (fw),
      .favour_i       (favour),
      .cand_valid_i   (cand_valid),
      .cand_i         (cand),
      .pick_valid_o   (pick_valid),
      .pick_o         (pick),
      .pick_ready_i   (pick_ready),
      .line_valid_i   (line_valid),
      .line_i         (line),
      .line_ready_o   (line_ready),
      .free_valid_o   (free_valid),
      .free_o         (free_idx),
      .dwr_valid_i    (dwr_valid),
      .dwr_i          (dwr),
      .dwr_ready_o    (dwr_ready),
      .dwr_rsp_valid_o(dwr_rsp_valid),
      .dwr_rsp_o      (dwr_rsp),
      .frd_valid_i    (frd_valid),
      .frd_i          (frd),
      .frd_ready_o    (frd_ready),
      .frd_rsp_valid_o(frd_rsp_valid),
      .frd_rsp_pair_o (frd_rsp_pair),
      .frd_rsp_o      (frd_rsp),
      .frd_rsp_deny_o(frd_rsp_deny),
      .ird_valid_i    (ird_valid),
      .ird_i          (ird),
      .ird_ready_o    (ird_ready),
      .ird_rsp_valid_o(ird_rsp_valid),
      .ird_rsp_pair_o (ird_rsp_pair),
      .ird_rsp_o      (ird_rsp),
      .ird_rsp_deny_o (ird_rsp_deny),
      .drained_o      (drained),
      .err_o          (err)
  );

  // model state
  wr_rec_t         wrs           [int];
  rd_rec_t         rds           [int];
  int              next_wr;
  int              next_rd;
  int              lines_q       [NumPairs]         [$];
  pend_t           sb_pipe       [       $];
  int              line_of_idx   [int];
  int              wr_of_addr    [longint unsigned];
  int              rd_of_addr    [longint unsigned];
  int              wr_of_id      [int];
  int              rd_of_id      [int];
  int              w_order       [       $];
  int              w_beat;
  pend_t           b_pend        [       $];
  rpend_t          r_pend        [       $];
  int              r_cur;
  rpend_t          r_cur_item;
  int              b_cur;
  pend_t           b_cur_item;
  int              exp_err       [string];
  int              dwr_q         [NumPairs]         [$];
  int              dwr_beat      [NumPairs];
  int              dwr_of_tag    [int];
  int              frd_cur       [NumPairs];
  int              ird_cur       [NumPairs];
  int              rd_of_key     [int];
  int              rd_open       [NumPairs];
  int              rd_open_max   [NumPairs];
  int              mgr_rd_open   [NumPairs];
  bit              line_idx_used [int];
  longint unsigned bus_drained   [NumPairs];
  longint unsigned dut_drained   [NumPairs];
  longint unsigned model_drained [NumPairs];
  longint unsigned win_beats     [NumPairs];
  longint unsigned ar_count      [NumPairs];
  int              cycle;
  int              errors;
  int              seed;
  knobs_t          kn;
  bit              measuring;
  longint unsigned wait_cycles;
  longint unsigned beat_cycles;
  int              last_sb_due;
  int              drops_seen;
  int              rd_drops_seen;
  int              b_errs_seen;
  int              ooo_b;
  int              ooo_r;
  int              overtaken     [NumPairs];
  int              first_checks;
  bit              traffic_lines;
  bit              traffic_reads;
  bit              check_first;
  int              max_wr_out;
  int              max_rd_out;
  int              lines_done;
  int              dwr_done;
  int              reads_done;
  int              grant_wait    [NumPairs];
  int              grant_wait_max[NumPairs];
  int              debt          [NumPairs];
  int              overtakes;
  fw_table_t       fw_past       [       2];
  bit              aw_wait;
  int              uncorr_lines;
  int              mask_drops;

  // the turn bound of the manager port section, in counted cycles
  function automatic int grant_bound(int p);
    int bound = 12 * BeatsPerLine + 16;
    for (int q = 0; q < NumPairs; q++) begin
      if (q != p) bound += 4 * ((cfg[q].weight == '0) ? 1 : int'(cfg[q].weight)) + BeatsPerLine - 1;
    end
    return bound;
  endfunction

  // pages of the line space
  localparam int LinePages = 256;

  function automatic int rnd(int n);
    return (n <= 1) ? 0 : int'($urandom % n);
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // firewall verdict from a region table, lowest-numbered enabled region wins
  function automatic bit fw_allows_in(fw_table_t regions, longint unsigned addr, int pair);
    longint unsigned page;
    page = addr >> RegionGranW;
    for (int r = 0; r < NumRegions; r++) begin
      if (regions[r].en && page >= longint'(regions[r].base) && page <= longint'(regions[r].limit)) begin
        return regions[r].allow[cfg[pair].domain];
      end
    end
    return 1'b0;
  endfunction

  function automatic bit fw_allows(longint unsigned addr, int pair);
    return fw_allows_in(fw, addr, pair);
  endfunction

  // memory read data
  function automatic logic [DataW-1:0] mem_data(longint unsigned addr);
    logic [31:0] a;
    a = addr[31:0];
    return {a ^ 32'h5a5a_1234, ~a, a * 32'd7, 32'hc0de_0000 ^ {16'h0, a[19:4]}};
  endfunction

  function automatic int popcnt(logic [StrbW-1:0] v);
    int n = 0;
    for (int i = 0; i < StrbW; i++) n += int'(v[i]);
    return n;
  endfunction

  function automatic string err_key(int kind, int pair, longint unsigned addr);
    return $sformatf("%0d/%0d/%0h", kind, pair, addr);
  endfunction

  function automatic void expect_err(err_kind_e kind, int pair, longint unsigned addr);
    string k = err_key(int'(kind), pair, addr);
    if (exp_err.exists(k)) exp_err[k]++;
    else exp_err[k] = 1;
  endfunction

  // address plan, pages per region set up in set_firewall
  function automatic longint unsigned pick_page(bit dev, int pair);
    int sel = rnd(100);
    if (dev) begin
      if (sel < 100 - kn.deny) return 64'h400 + 64'(rnd(256));
      else if (sel % 2 == 0) return 64'h500 + 64'(rnd(256));
      else return 64'h700 + 64'(rnd(256));
    end
    if (sel < 100 - kn.deny) begin
      if (sel % 3 == 0) return 64'h180 + 64'(rnd(64));
      return 64'h100 + 64'(rnd(LinePages));
    end
    case (sel % 3)
      0: return 64'h200 + 64'(rnd(256));
      1: return 64'h300 + 64'(rnd(256));
      default: return 64'h700 + 64'(rnd(256));
    endcase
  endfunction

  function automatic void set_firewall();
    fw = '0;
    for (int p = 0; p < NumPairs; p++) cfg[p].domain = domain_t'((3 * p + 1) % NumDomains);
    // line space, every pair
    fw[0].en = 1'b1;
    fw[0].base = 28'h100;
    fw[0].limit = 28'h1ff;
    for (int p = 0; p < NumPairs; p++) fw[0].allow[cfg[p].domain] = 1'b1;
    // overlap refused by a later region, region 0 wins
    fw[1].en = 1'b1;
    fw[1].base = 28'h180;
    fw[1].limit = 28'h1bf;
    fw[1].allow = '0;
    // no pair allowed
    fw[2].en = 1'b1;
    fw[2].base = 28'h200;
    fw[2].limit = 28'h2ff;
    fw[2].allow = 16'h0;
    // disabled region
    fw[3].en = 1'b0;
    fw[3].base = 28'h300;
    fw[3].limit = 28'h3ff;
    fw[3].allow = 16'hffff;
    // device space, every pair
    fw[5].en = 1'b1;
    fw[5].base = 28'h400;
    fw[5].limit = 28'h4ff;
    fw[5].device = 1'b1;
    for (int p = 0; p < NumPairs; p++) fw[5].allow[cfg[p].domain] = 1'b1;
    // device space of odd pairs only
    fw[9].en = 1'b1;
    fw[9].base = 28'h500;
    fw[9].limit = 28'h5ff;
    fw[9].device = 1'b1;
    for (int p = 1; p < NumPairs; p += 2) fw[9].allow[cfg[p].domain] = 1'b1;
    // read space, every pair
    fw[15].en = 1'b1;
    fw[15].base = 28'h800;
    fw[15].limit = 28'h8ff;
    for (int p = 0; p < NumPairs; p++) fw[15].allow[cfg[p].domain] = 1'b1;
  endfunction

  // the line space loses the allow bit of one pair; its lines that have no aw offered yet, also
  // those the drain holds, must now be refused
  function automatic int revoke_lines(int pair);
    longint unsigned offered;
    int held;
    offered = mgr_req.aw_valid ? 64'(mgr_req.aw.addr) : '1;
    fw[0].allow[cfg[pair].domain] = 1'b0;
    held = 0;
    foreach (wrs[id]) begin
      if (!wrs[id].dev && wrs[id].pair == pair && wrs[id].pass && wrs[id].addr != offered &&
          wrs[id].state inside {StQueued, StPicked, StArrived}) begin
        wrs[id].pass = fw_allows(wrs[id].addr, pair);
        if (!wrs[id].pass && wrs[id].state == StArrived) begin
          expect_err(ErrFirewall, pair, wrs[id].addr);
          held++;
        end
      end
    end
    return held;
  endfunction

  function automatic int new_line_idx();
    int idx;
    for (int tries = 0; tries < 4096; tries++) begin
      idx = rnd(NumLines);
      if (!line_idx_used.exists(idx)) begin
        line_idx_used[idx] = 1;
        return idx;
      end
    end
    return -1;
  endfunction

  // a committed line for the store buffer model
  function automatic void add_line(int pair);
    wr_rec_t r;
    longint unsigned addr;
    int id;
    int idx;
    idx = new_line_idx();
    if (idx < 0) return;
    do begin
      addr = (pick_page(1'b0, pair) << RegionGranW) | (64'(rnd(64)) << LineOffW);
    end while (wr_of_addr.exists(
        addr
    ) || wr_of_addr.exists(
        addr + 16
    ) || wr_of_addr.exists(
        addr + 32
    ) || wr_of_addr.exists(
        addr + 48
    ));
    r.pair  = pair;
    r.dev   = 1'b0;
    r.pass  = fw_allows(addr, pair);
    r.state = StQueued;
    case (kn.len_mode)
      1: begin
        r.first = 0;
        r.last  = 3;
      end
      3: begin
        r.first = rnd(4);
        r.last  = r.first;
      end
      2: begin
        r.first = (pair % 2 == 0) ? rnd(4) : 0;
        r.last  = (pair % 2 == 0) ? r.first : 3;
      end
      default: begin
        r.first = rnd(4);
        r.last  = r.first + rnd(4 - r.first);
      end
    endcase
    r.len = r.last - r.first;
    r.size = BeatOffW;
    r.line_idx = idx;
    r.tag = 0;
    r.b_resp = 0;
    for (int b = 0; b < BeatsPerLine; b++) begin
      r.line_data[b*DataW+:DataW] = {$urandom, $urandom, $urandom, $urandom};
      if (b < r.first || b > r.last) r.line_mask[b*StrbW+:StrbW] = '0;
      else if (kn.len_mode != 0) r.line_mask[b*StrbW+:StrbW] = '1;
      else if (b == r.first || b == r.last)
        r.line_mask[b*StrbW+:StrbW] = StrbW'($urandom) | StrbW'(1);
      else r.line_mask[b*StrbW+:StrbW] = chance(20) ? '0 : StrbW'($urandom);
    end
    // uncorrectable words from the store buffer, in the written beats or in the byte mask
    r.uncorr = '0;
    if (kn.uncorr > 0 && chance(kn.uncorr)) begin
      if (chance(20)) r.uncorr[MaskWord] = 1'b1;
      else begin
        r.uncorr[2*(r.first+rnd(r.len+1))+rnd(2)] = 1'b1;
        if (chance(30)) r.uncorr[rnd(MaskWord)] = 1'b1;
      end
    end
    r.skip = r.uncorr[MaskWord];
    for (int k = 0; k < 4; k++) begin
      r.beat_data[k] = (k <= r.len) ? r.line_data[(r.first+k)*DataW+:DataW] : '0;
      r.beat_strb[k] = (k <= r.len) ? r.line_mask[(r.first+k)*StrbW+:StrbW] : '0;
      for (int w = 0; w < 2; w++) begin
        if (k <= r.len && r.uncorr[2*(r.first+k)+w]) r.beat_strb[k][8*w+:8] = '0;
      end
    end
    // a line left without a written byte is not issued either
    if (r.beat_strb == '0) r.skip = 1'b1;
    r.addr = addr + 64'(r.first * StrbW);
    id = next_wr++;
    wrs[id] = r;
    wr_of_addr[r.addr] = id;
    line_of_idx[idx] = id;
    lines_q[pair].push_back(id);
  endfunction

  // a released device write for the eb_io model
  function automatic void add_dwr(int pair);
    wr_rec_t r;
    longint unsigned addr;
    int id;
    int tag;
    tag = -1;
    for (int t = 0; t < 32; t++) begin
      if (!dwr_of_tag.exists(pair * 32 + t)) begin
        tag = t;
        break;
      end
    end
    if (tag < 0) return;
    r.pair = pair;
    r.dev = 1'b1;
    r.state = StQueued;
    r.tag = tag;
    r.b_resp = 0;
    r.line_idx = -1;
    r.uncorr = '0;
    r.skip = 1'b0;
    do begin
      addr = (pick_page(1'b1, pair) << RegionGranW) | (64'(rnd(64)) << LineOffW);
      if (chance(25)) begin
        r.size = 2;
        r.len  = 0;
        addr += 64'(rnd(16) & ~3);
      end else begin
        r.size  = BeatOffW;
        r.first = rnd(4);
        r.len   = rnd(4 - r.first);
        addr += 64'(r.first * StrbW);
      end
    end while (wr_of_addr.exists(
        addr
    ));
    r.addr  = addr;
    r.pass  = fw_allows(addr, pair);
    r.first = 0;
    r.last  = r.len;
    for (int k = 0; k < 4; k++) begin
      r.beat_data[k] = {$urandom, $urandom, $urandom, $urandom};
      if (r.size == 2) r.beat_strb[k] = (k == 0) ? (StrbW'(4'hf) << (addr % StrbW)) : '0;
      else r.beat_strb[k] = (k <= r.len) ? StrbW'($urandom) : '0;
    end
    id = next_wr++;
    wrs[id] = r;
    wr_of_addr[addr] = id;
    dwr_of_tag[pair*32+tag] = id;
    dwr_q[pair].push_back(id);
  endfunction

  // a manager read for the fwd or eb_io model
  function automatic int add_read(int src, int pair);
    rd_rec_t r;
    longint unsigned addr;
    int id;
    int tag;
    tag = -1;
    for (int t = 0; t < 32; t++) begin
      int key = (src == 0) ? t : 1024 + pair * 32 + t;
      if (!rd_of_key.exists(key)) begin
        tag = t;
        break;
      end
    end
    if (tag < 0) return -1;
    do begin
      if (chance(100 - kn.deny)) addr = (64'h800 + 64'(rnd(256))) << RegionGranW;
      else addr = pick_page(src == 1, pair) << RegionGranW;
      addr |= 64'(rnd(64)) << LineOffW;
      r.len = rnd(4);
      addr += 64'(rnd(4 - r.len) * StrbW);
    end while (rd_of_addr.exists(
        addr
    ));
    r.src = src;
    r.pair = pair;
    r.tag = tag;
    r.addr = addr;
    r.pass = fw_allows(addr, pair);
    r.state = StQueued;
    r.sent = 0;
    r.rcvd = 0;
    id = next_rd++;
    rds[id] = r;
    rd_of_addr[addr] = id;
    rd_of_key[(src==0)?tag : 1024+pair*32+tag] = id;
    return id;
  endfunction

  function automatic void retire_read(int id);
    rd_rec_t r = rds[id];
    rd_of_addr.delete(r.addr);
    rd_of_key.delete((r.src == 0) ? r.tag : 1024 + r.pair * 32 + r.tag);
    rds.delete(id);
  endfunction

  function automatic void retire_write(int id);
    wr_rec_t r = wrs[id];
    wr_of_addr.delete(r.addr);
    if (r.dev) dwr_of_tag.delete(r.pair * 32 + r.tag);
    else begin
      line_of_idx.delete(r.line_idx);
      line_idx_used.delete(r.line_idx);
    end
    wrs.delete(id);
  endfunction

  // clear everything in flight at a reset, keep what was never accepted
  function automatic void model_reset();
    int ids[$];
    foreach (wrs[id]) begin
      if (wrs[id].state != StQueued || (wrs[id].dev && dwr_beat[wrs[id].pair] > 0 &&
          dwr_q[wrs[id].pair].size() > 0 && dwr_q[wrs[id].pair][0] == id))
        ids.push_back(id);
    end
    foreach (ids[i]) begin
      int p = wrs[ids[i]].pair;
      if (wrs[ids[i]].dev && dwr_q[p].size() > 0 && dwr_q[p][0] == ids[i])
        void'(dwr_q[p].pop_front());
      retire_write(ids[i]);
    end
    ids.delete();
    foreach (rds[id]) if (rds[id].state != StQueued) ids.push_back(id);
    foreach (ids[i]) retire_read(ids[i]);
    for (int p = 0; p < NumPairs; p++) begin
      dwr_beat[p] = 0;
      overtaken[p] = 0;
      rd_open[p] = 0;
      mgr_rd_open[p] = 0;
      bus_drained[p] = 0;
      dut_drained[p] = 0;
      model_drained[p] = 0;
      grant_wait[p] = 0;
      debt[p] = 0;
      if (frd_cur[p] >= 0 && !rds.exists(frd_cur[p])) frd_cur[p] = -1;
      if (ird_cur[p] >= 0 && !rds.exists(ird_cur[p])) ird_cur[p] = -1;
    end
    sb_pipe.delete();
    w_order.delete();
    w_beat = 0;
    b_pend.delete();
    r_pend.delete();
    wr_of_id.delete();
    rd_of_id.delete();
    exp_err.delete();
    b_cur = 0;
    r_cur = 0;
    last_sb_due = 0;
    aw_wait = 1'b0;
  endfunction

  // checks on the ending cycle
  task automatic sample ();
    int id;
    bit [NumPairs-1:0] rd_waiting;
    bit [NumPairs-1:0] rd_granted;
    bit stalled;
    int waiting_bursts;

    // turn bound, counting only cycles that the manager, the trackers and the store buffer leave free
    stalled = (mgr_req.aw_valid && !mgr_rsp.aw_ready) || (mgr_req.w_valid && !mgr_rsp.w_ready) ||
        wr_of_id.num() >= MgrWrites || (pick_valid && !pick_ready) || favour != '0;
    for (int p = 0; p < NumPairs; p++) begin
      bit granted;
      granted = (pick_valid && pick_ready && int'(pick) == p) || dwr_ready[p];
      if (!(cand_valid[p] || dwr_valid[p]) || granted) begin
        grant_wait[p] = 0;
      end else if (!stalled) begin
        grant_wait[p]++;
        if (grant_wait[p] > grant_wait_max[p]) grant_wait_max[p] = grant_wait[p];
        if (grant_wait[p] == grant_bound(p) + 1)
          fail($sformatf("pair %0d waited over %0d cycles for the port", p, grant_bound(p)));
      end
    end

    // while borrowers are favoured, another pair is picked only from a pick held before
    if (favour != '0 && pick_valid && pick_ready && !favour[pick] && (cand_valid & favour) != '0)
      overtakes++;

    // the first cycle after a reset takes a transfer
    if (check_first) begin
      // a device write of the chosen pair starts its own burst instead of a pick
      if (cand_valid != '0 && !pick_valid && dwr_valid == '0)
        fail("no pick in the first cycle after reset");
      if ((frd_valid | ird_valid) != '0 && (frd_ready | ird_ready) == '0)
        fail("no read taken in the first cycle after reset");
      if (!mgr_req.b_ready || !mgr_req.r_ready)
        fail("manager B or R ready low in the first cycle after reset");
      check_first = 1'b0;
      first_checks++;
    end

    // read round robin: a pair holding a credit is passed over by each other pair at most once
    for (int p = 0; p < NumPairs; p++) begin
      rd_waiting[p] = (frd_valid[p] || ird_valid[p]) && rd_open[p] < int'(cfg[p].rd_credits);
      rd_granted[p] = (frd_valid[p] && frd_ready[p]) || (ird_valid[p] && ird_ready[p]);
    end
    for (int p = 0; p < NumPairs; p++) begin
      if (!rd_waiting[p] || rd_granted[p]) overtaken[p] = 0;
      else if (rd_granted != '0) begin
        overtaken[p]++;
        if (overtaken[p] > NumPairs - 1)
          fail($sformatf("pair %0d passed over %0d times by reads", p, overtaken[p]));
      end
    end

    // line picks and the store buffer answer
    if (pick_valid && pick_ready) begin
      if (!cand_valid[pick] || lines_q[pick].size() == 0)
        fail($sformatf("pick of pair %0d without a line", pick));
      else begin
        int due;
        id = lines_q[pick].pop_front();
        wrs[id].state = StPicked;
        due = cycle + 1 + rnd(kn.sb_latency);
        if (due < last_sb_due) due = last_sb_due;
        last_sb_due = due;
        sb_pipe.push_back('{rec: id, due: due});
      end
    end
    if (line_valid && line_ready) begin
      id = sb_pipe.pop_front().rec;
      wrs[id].state = StArrived;
      if (!wrs[id].pass) expect_err(ErrFirewall, wrs[id].pair, wrs[id].addr);
    end else if (line_valid) begin
      fail("line refused by the drain");
    end

    // at most three bursts, an offered aw included, hold w beats not yet offered
    waiting_bursts = int'(w_order.size()) + int'(mgr_req.aw_valid) -
        int'(mgr_req.w_valid && mgr_req.w.last);
    if (waiting_bursts > 3) fail($sformatf("%0d bursts wait for w beats", waiting_bursts));

    // a write is checked against the firewall of two cycles before its aw is first offered
    if (mgr_req.aw_valid && !aw_wait) begin
      if (!fw_allows_in(fw_past[1], 64'(mgr_req.aw.addr), int'(mgr_req.aw.id[MgrIdW-1:MgrTrkW])))
        fail($sformatf("aw %h offered outside the regions of its pair", mgr_req.aw.addr));
    end
    aw_wait = mgr_req.aw_valid && !mgr_rsp.aw_ready;
    fw_past[1] = fw_past[0];
    fw_past[0] = fw;

    // address channel
    if (mgr_req.aw_valid && mgr_rsp.aw_ready) begin
      longint unsigned a = 64'(mgr_req.aw.addr);
      int mid = int'(mgr_req.aw.id);
      if (!wr_of_addr.exists(a)) fail($sformatf("aw to unknown address %h", a));
      else begin
        id = wr_of_addr[a];
        if (!wrs[id].pass) fail($sformatf("aw %h refused by the firewall was issued", a));
        if (wrs[id].skip) fail($sformatf("aw %h issued for a line with nothing to write", a));
        if (wrs[id].state != StArrived) fail($sformatf("aw %h in state %0d", a, wrs[id].state));
        if (int'(mgr_req.aw.id[MgrIdW-1:MgrTrkW]) != wrs[id].pair) fail("aw id pair field");
        if (wr_of_id.exists(mid)) fail($sformatf("aw id %0h already outstanding", mid));
        if (int'(mgr_req.aw.len) != wrs[id].len) fail("aw len");
        if (int'(mgr_req.aw.size) != wrs[id].size) fail("aw size");
        if (mgr_req.aw.burst != BurstIncr) fail("aw burst");
        if (mgr_req.aw.cache != (wrs[id].dev ? 4'b0000 : 4'b0011)) fail("aw cache");
        if (wr_of_id.num() >= MgrWrites) fail("more than the manager write limit outstanding");
        if (wr_of_id.num() + 1 > max_wr_out) max_wr_out = wr_of_id.num() + 1;
        wrs[id].state = StIssued;
        wr_of_id[mid] = id;
        w_order.push_back(id);
      end
    end

    // data channel
    if (mgr_req.w_valid && mgr_rsp.w_ready) begin
      if (w_order.size() == 0) fail("w beat without an issued aw");
      else begin
        id = w_order[0];
        if (mgr_req.w.data != wrs[id].beat_data[w_beat])
          fail($sformatf("w data of %h beat %0d", wrs[id].addr, w_beat));
        if (mgr_req.w.strb != wrs[id].beat_strb[w_beat])
          fail($sformatf("w strobes of %h beat %0d", wrs[id].addr, w_beat));
        if (mgr_req.w.last != (w_beat == wrs[id].len)) fail("w last");
        bus_drained[wrs[id].pair] += longint'(popcnt(mgr_req.w.strb));
        win_beats[wrs[id].pair]++;
        if (w_beat == wrs[id].len) begin
          void'(w_order.pop_front());
          w_beat = 0;
          wrs[id].state = StData;
          b_pend.push_back('{rec: id, due: cycle + 1 + rnd(kn.b_delay)});
        end else begin
          w_beat++;
        end
      end
    end

    // write responses
    if (mgr_rsp.b_valid && mgr_req.b_ready) begin
      int mid = int'(mgr_rsp.b.id);
      id = wr_of_id[mid];
      wrs[id].state = StAnswered;
      wrs[id].b_resp = int'(mgr_rsp.b.resp);
      if (mgr_rsp.b.resp != RespOkay) expect_err(ErrMgrResp, wrs[id].pair, wrs[id].addr);
      wr_of_id.delete(mid);
      b_cur = 0;
    end

    // line frees
    if (free_valid) begin
      if (!line_of_idx.exists(int'(free_idx)))
        fail($sformatf("free of unknown line %0d", free_idx));
      else begin
        bit issue;
        id = line_of_idx[int'(free_idx)];
        issue = wrs[id].pass && !wrs[id].skip;
        if (issue && wrs[id].state != StAnswered)
          fail($sformatf("line %0d freed in state %0d", free_idx, wrs[id].state));
        if (!issue) begin
          if (wrs[id].state != StArrived)
            fail($sformatf("refused line %0d freed in state %0d", free_idx, wrs[id].state));
          if (wrs[id].pass) mask_drops++;
          else drops_seen++;
        end
        if (issue) begin
          for (int k = 0; k <= wrs[id].len; k++)
          model_drained[wrs[id].pair] += longint'(popcnt(wrs[id].beat_strb[k]));
        end
        if (wrs[id].uncorr != '0) uncorr_lines++;
        if (issue) lines_done++;
        if (debt[wrs[id].pair] > 0) debt[wrs[id].pair]--;
        retire_write(id);
      end
    end

    // device write beats and answers
    for (int p = 0; p < NumPairs; p++) begin
      if (dwr_valid[p] && dwr_ready[p]) begin
        id = dwr_q[p][0];
        if (dwr_beat[p] == wrs[id].len) begin
          void'(dwr_q[p].pop_front());
          dwr_beat[p]   = 0;
          wrs[id].state = StArrived;
          if (!wrs[id].pass) expect_err(ErrFirewall, p, wrs[id].addr);
        end else begin
          dwr_beat[p]++;
        end
      end
      if (dwr_rsp_valid[p]) begin
        int key = p * 32 + int'(dwr_rsp.tag);
        if (!dwr_of_tag.exists(key))
          fail($sformatf("device write answer to pair %0d tag %0d not outstanding", p, dwr_rsp.tag
               ));
        else begin
          id = dwr_of_tag[key];
          if (wrs[id].pass) begin
            if (wrs[id].state != StAnswered) fail("device write answered before its b");
            if (int'(dwr_rsp.resp) != wrs[id].b_resp) fail("device write answer resp");
            for (int k = 0; k <= wrs[id].len; k++)
            model_drained[p] += longint'(popcnt(wrs[id].beat_strb[k]));
          end else begin
            if (wrs[id].state != StArrived) fail("refused device write answered in a wrong state");
            if (dwr_rsp.resp != RespSlvErr) fail("refused device write not answered with slverr");
            drops_seen++;
          end
          if (wrs[id].pass) dwr_done++;
          retire_write(id);
        end
      end
    end

    // read requests
    for (int p = 0; p < NumPairs; p++) begin
      if (frd_valid[p] && frd_ready[p]) begin
        rds[frd_cur[p]].state = StPicked;
        if (!rds[frd_cur[p]].pass) expect_err(ErrFirewall, p, rds[frd_cur[p]].addr);
        frd_cur[p] = -1;
        rd_open[p]++;
      end
      if (ird_valid[p] && ird_ready[p]) begin
        rds[ird_cur[p]].state = StPicked;
        if (!rds[ird_cur[p]].pass) expect_err(ErrFirewall, p, rds[ird_cur[p]].addr);
        ird_cur[p] = -1;
        rd_open[p]++;
      end
    end

    if (mgr_req.ar_valid && mgr_rsp.ar_ready) begin
      longint unsigned a = 64'(mgr_req.ar.addr);
      int mid = int'(mgr_req.ar.id);
      if (!rd_of_addr.exists(a)) fail($sformatf("ar to unknown address %h", a));
      else begin
        id = rd_of_addr[a];
        if (!rds[id].pass) fail($sformatf("ar %h refused by the firewall was issued", a));
        if (rds[id].state != StPicked) fail("ar of a read not accepted");
        if (int'(mgr_req.ar.id[MgrIdW-1:MgrTrkW]) != rds[id].pair) fail("ar id pair field");
        if (rd_of_id.exists(mid)) fail($sformatf("ar id %0h already outstanding", mid));
        if (int'(mgr_req.ar.len) != rds[id].len || mgr_req.ar.size != 3'(BeatOffW) || mgr_req.ar.burst != BurstIncr)
          fail("ar burst fields");
        if (mgr_req.ar.cache != (rds[id].src == 1 ? 4'b0000 : 4'b0011)) fail("ar cache");
        if (rd_of_id.num() >= MgrReads) fail("more than the manager read limit outstanding");
        if (rd_of_id.num() + 1 > max_rd_out) max_rd_out = rd_of_id.num() + 1;
        rds[id].state = StIssued;
        rd_of_id[mid] = id;
        mgr_rd_open[rds[id].pair]++;
        ar_count[rds[id].pair]++;
        r_pend.push_back('{id: mid, rec: id, due: cycle + 1 + rnd(kn.r_delay), beat: 0});
      end
    end

    if (mgr_rsp.r_valid && mgr_req.r_ready) begin
      id = r_cur_item.rec;
      if (r_cur_item.beat == rds[id].len) begin
        rd_of_id.delete(r_cur_item.id);
        mgr_rd_open[rds[id].pair]--;
      end
      rds[id].sent++;
      r_cur = 0;
    end

    // read answers towards fwd and eb_io
    if (frd_rsp_valid) check_rsp(0, int'(frd_rsp_pair), frd_rsp);
    if (ird_rsp_valid) check_rsp(1, int'(ird_rsp_pair), ird_rsp);
    if (frd_rsp_valid && ird_rsp_valid) fail("both answer ports in one cycle");

    // read credits, a request may be taken in the cycle of the answer that frees its credit
    for (int p = 0; p < NumPairs; p++) begin
      if (rd_open[p] > int'(cfg[p].rd_credits))
        fail($sformatf("pair %0d holds %0d reads over %0d credits", p, rd_open[p], cfg[p].rd_credits
             ));
      if (rd_open[p] > rd_open_max[p]) rd_open_max[p] = rd_open[p];
    end

    // error records
    if (err.valid) begin
      string k = err_key(int'(err.kind), int'(err.pair), 64'(err.addr));
      if (!exp_err.exists(k)) fail($sformatf("unexpected error record %s", k));
      else begin
        exp_err[k]--;
        if (exp_err[k] == 0) exp_err.delete(k);
        if (err.kind == ErrMgrResp) b_errs_seen++;
      end
    end

    // drained bytes
    for (int p = 0; p < NumPairs; p++) begin
      dut_drained[p] += longint'(drained[p]);
      if (dut_drained[p] > bus_drained[p] || bus_drained[p] > dut_drained[p] + StrbW)
        fail($sformatf(
             "pair %0d drained %0d bytes against %0d on the bus", p, dut_drained[p], bus_drained[p]
             ));
    end
  endtask

  // the r beat a response must match: the memory's beat, or slverr for a refused read
  task automatic check_rsp(int src, int pair, mrd_rsp_t rsp);
    int key = (src == 0) ? int'(rsp.tag) : 1024 + pair * 32 + int'(rsp.tag);
    int id;
    logic [DataW-1:0] exp_data;
    axi_resp_e exp_resp;
    if (!rd_of_key.exists(key)) begin
      fail($sformatf("answer to %0d pair %0d tag %0d not outstanding", src, pair, rsp.tag));
      return;
    end
    id = rd_of_key[key];
    if (rds[id].pair != pair) fail("answer to the wrong pair");
    if (rds[id].pass) begin
      if (rds[id].rcvd >= rds[id].sent) fail("answer ahead of the memory");
      exp_data = mem_data(rds[id].addr + 64'(rds[id].rcvd * StrbW));
      exp_resp = (((rds[id].addr >> 4) + 64'(rds[id].rcvd)) % 7 == 0 && kn.r_err > 0) ? RespSlvErr : RespOkay;
    end else begin
      exp_data = '0;
      exp_resp = RespSlvErr;
      if (rds[id].rcvd == 0) rd_drops_seen++;
    end
    if (rsp.data != exp_data) fail($sformatf("read %h beat %0d data", rds[id].addr, rds[id].rcvd));
    if (rsp.resp != exp_resp) fail($sformatf("read %h beat %0d resp", rds[id].addr, rds[id].rcvd));
    if ((src == 0 ? frd_rsp_deny : ird_rsp_deny) != !rds[id].pass)
      fail($sformatf("read %h beat %0d refused flag", rds[id].addr, rds[id].rcvd));
    if (rsp.last != (rds[id].rcvd == rds[id].len)) fail("read last");
    rds[id].rcvd++;
    if (rds[id].rcvd > rds[id].len) begin
      rd_open[pair]--;
      reads_done++;
      retire_read(id);
    end
  endtask

  // new traffic
  task automatic generate_traffic(bit lines_on, bit reads_on);
    for (int p = 0; p < NumPairs; p++) begin
      if (lines_on) begin
        while (kn.line_backlog > 0 && lines_q[p].size() < kn.line_backlog && line_idx_used.num() < NumLines - 8)
        add_line(p);
        if (kn.line_backlog == 0 && chance(kn.line_rate) && line_idx_used.num() < NumLines - 8)
          add_line(p);
        if (chance(kn.dwr_rate) && dwr_q[p].size() < 4) add_dwr(p);
      end
      if (reads_on) begin
        if (frd_cur[p] < 0 && chance(kn.read_rate)) frd_cur[p] = add_read(0, p);
        if (ird_cur[p] < 0 && chance(kn.ird_rate)) ird_cur[p] = add_read(1, p);
      end
    end
  endtask

  // inputs for the next cycle
  task automatic drive();
    // store buffer heads and answers
    for (int p = 0; p < NumPairs; p++) begin
      cand_valid[p] <= lines_q[p].size() > 0;
      if (lines_q[p].size() > 0) begin
        wr_rec_t r = wrs[lines_q[p][0]];
        cand[p].line  <= line_idx_t'(r.line_idx);
        cand[p].addr  <= line_addr_t'(r.addr >> LineOffW);
        cand[p].first <= beat_idx_t'(r.first);
        cand[p].last  <= beat_idx_t'(r.last);
      end else begin
        cand[p] <= 'x;
      end
    end
    pick_ready <= chance(kn.pick_ready);
    for (int p = 0; p < NumPairs; p++) favour[p] <= rst_n && debt[p] > 0;
    if (sb_pipe.size() > 0 && sb_pipe[0].due <= cycle) begin
      wr_rec_t r = wrs[sb_pipe[0].rec];
      line_valid  <= 1'b1;
      line.line   <= line_idx_t'(r.line_idx);
      line.pair   <= pair_t'(r.pair);
      line.addr   <= line_addr_t'(r.addr >> LineOffW);
      line.first  <= beat_idx_t'(r.first);
      line.last   <= beat_idx_t'(r.last);
      line.data   <= r.line_data;
      line.mask   <= r.line_mask;
      line.uncorr <= r.uncorr;
    end else begin
      line_valid <= 1'b0;
      line <= 'x;
    end

    // device writes
    for (int p = 0; p < NumPairs; p++) begin
      if (dwr_q[p].size() > 0) begin
        wr_rec_t r = wrs[dwr_q[p][0]];
        dwr_valid[p] <= 1'b1;
        dwr[p].addr  <= addr_t'(r.addr);
        dwr[p].len   <= 8'(r.len);
        dwr[p].size  <= 3'(r.size);
        dwr[p].burst <= BurstIncr;
        dwr[p].data  <= r.beat_data[dwr_beat[p]];
        dwr[p].strb  <= r.beat_strb[dwr_beat[p]];
        dwr[p].last  <= dwr_beat[p] == r.len;
        dwr[p].tag   <= trk_t'(r.tag);
      end else begin
        dwr_valid[p] <= 1'b0;
        dwr[p] <= 'x;
      end
    end

    // reads
    for (int p = 0; p < NumPairs; p++) begin
      frd_valid[p] <= frd_cur[p] >= 0;
      ird_valid[p] <= ird_cur[p] >= 0;
      if (frd_cur[p] >= 0) begin
        rd_rec_t r = rds[frd_cur[p]];
        frd[p] <= '{
            addr: addr_t'(r.addr),
            len: 8'(r.len),
            size: 3'(BeatOffW),
            burst: BurstIncr,
            tag: trk_t'(r.tag)
        };
      end else begin
        frd[p] <= 'x;
      end
      if (ird_cur[p] >= 0) begin
        rd_rec_t r = rds[ird_cur[p]];
        ird[p] <= '{
            addr: addr_t'(r.addr),
            len: 8'(r.len),
            size: 3'(BeatOffW),
            burst: BurstIncr,
            tag: trk_t'(r.tag)
        };
      end else begin
        ird[p] <= 'x;
      end
    end

    // memory
    mgr_rsp.aw_ready <= chance(kn.aw_ready);
    mgr_rsp.w_ready  <= chance(kn.w_ready);
    mgr_rsp.ar_ready <= chance(kn.ar_ready);

    if (!b_cur) begin
      int due_idx[$];
      foreach (b_pend[i]) if (b_pend[i].due <= cycle) due_idx.push_back(i);
      if (due_idx.size() > 0) begin
        int pick_i = due_idx[rnd(due_idx.size())];
        if (pick_i != 0) ooo_b++;
        b_cur_item = b_pend[pick_i];
        b_pend.delete(pick_i);
        b_cur = 1;
      end
    end
    mgr_rsp.b_valid <= b_cur != 0;
    if (b_cur) begin
      wr_rec_t r = wrs[b_cur_item.rec];
      int mid = -1;
      foreach (wr_of_id[m]) if (wr_of_id[m] == b_cur_item.rec) mid = m;
      mgr_rsp.b.id   <= mgr_id_t'(mid);
      mgr_rsp.b.resp <= (kn.b_err > 0 && ((r.addr >> 4) % 5 == 0)) ? RespSlvErr : RespOkay;
    end else begin
      mgr_rsp.b <= 'x;
    end

    if (!r_cur) begin
      int due_idx[$];
      foreach (r_pend[i]) if (r_pend[i].due <= cycle) due_idx.push_back(i);
      if (due_idx.size() > 0) begin
        int pick_i = due_idx[rnd(due_idx.size())];
        if (pick_i != 0) ooo_r++;
        r_cur_item = r_pend[pick_i];
        if (r_cur_item.beat == rds[r_cur_item.rec].len) r_pend.delete(pick_i);
        else r_pend[pick_i].beat++;
        r_cur = 1;
      end
    end
    mgr_rsp.r_valid <= r_cur != 0;
    if (r_cur) begin
      rd_rec_t r = rds[r_cur_item.rec];
      longint unsigned a = r.addr + 64'(r_cur_item.beat * StrbW);
      mgr_rsp.r.id   <= mgr_id_t'(r_cur_item.id);
      mgr_rsp.r.data <= mem_data(a);
      mgr_rsp.r.resp <= ((a >> 4) % 7 == 0 && kn.r_err > 0) ? RespSlvErr : RespOkay;
      mgr_rsp.r.last <= r_cur_item.beat == r.len;
    end else begin
      mgr_rsp.r <= 'x;
    end
  endtask

  // outputs while the reset is asserted
  task automatic check_in_reset();
    if (line_ready || |frd_ready || |ird_ready || |dwr_ready || mgr_req.b_ready || mgr_req.r_ready)
      fail("a ready output is high in reset");
    if (pick_valid || mgr_req.aw_valid || mgr_req.w_valid || mgr_req.ar_valid || free_valid ||
        frd_rsp_valid || ird_rsp_valid || |dwr_rsp_valid || err.valid)
      fail("a valid output is high in reset");
  endtask

  // the model and the drivers run once a cycle, the test sequence moves on negative edges
  always @(posedge clk) begin
    cycle++;
    if (cycle > MaxCycles) begin
      fail("watchdog: cycle limit reached");
      finish();
    end
    if (!rst_n) begin
      check_in_reset();
    end else begin
      if (measuring) begin
        bit waiting;
        waiting = 0;
        for (int p = 0; p < NumPairs; p++) if (lines_q[p].size() > 0) waiting = 1;
        if (sb_pipe.size() > 0 || w_order.size() > 0) waiting = 1;
        foreach (wrs[id])
        if (!wrs[id].dev && (wrs[id].state == StArrived || wrs[id].state == StIssued)) waiting = 1;
        if (waiting) begin
          wait_cycles++;
          if (mgr_req.w_valid && mgr_rsp.w_ready) beat_cycles++;
        end
      end
      sample ();
    end
    generate_traffic(traffic_lines, traffic_reads);
    drive();
  end

  task automatic run(int cycles, bit lines_on, bit reads_on);
    traffic_lines = lines_on;
    traffic_reads = reads_on;
    repeat (cycles) @(negedge clk);
  endtask

  // stop new traffic and wait until every record is done
  task automatic quiesce(string name);
    int guard = 0;
    kn.line_backlog = 0;
    traffic_lines   = 1'b0;
    traffic_reads   = 1'b0;
    while (wrs.num() > 0 || rds.num() > 0 || exp_err.num() > 0) begin
      @(negedge clk);
      guard++;
      if (guard > 20000) begin
        fail($sformatf(
             "%s: traffic did not complete, %0d writes, %0d reads, %0d errors left",
             name,
             wrs.num(),
             rds.num(),
             exp_err.num()
             ));
        foreach (wrs[id])
        $display(
            "  write %h pair %0d state %0d pass %0d dev %0d",
            wrs[id].addr,
            wrs[id].pair,
            wrs[id].state,
            wrs[id].pass,
            wrs[id].dev
        );
        foreach (exp_err[k]) $display("  error %s", k);
        finish();
      end
    end
    repeat (4) @(negedge clk);
    for (int p = 0; p < NumPairs; p++) begin
      if (dut_drained[p] != model_drained[p] || bus_drained[p] != model_drained[p])
        fail($sformatf(
             "%s: pair %0d drained %0d, bus %0d, model %0d",
             name,
             p,
             dut_drained[p],
             bus_drained[p],
             model_drained[p]
             ));
      if (frd_cur[p] >= 0 || ird_cur[p] >= 0) fail("read still presented");
    end
    $display("%s: done at cycle %0d", name, cycle);
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    early_rst_n = 1'b0;
    traffic_lines = 1'b0;
    traffic_reads = 1'b0;
    repeat (cycles) @(negedge clk);
    model_reset();
    drive();
    early_rst_n = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    check_first = 1'b1;
  endtask

  task automatic finish();
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  endtask

  function automatic knobs_t quiet_knobs();
    knobs_t k;
    k.pick_ready = 100;
    k.aw_ready = 100;
    k.w_ready = 100;
    k.ar_ready = 100;
    k.b_delay = 16;
    k.r_delay = 16;
    k.b_err = 0;
    k.r_err = 0;
    k.line_rate = 0;
    k.line_backlog = 0;
    k.len_mode = 0;
    k.read_rate = 0;
    k.dwr_rate = 0;
    k.ird_rate = 0;
    k.deny = 0;
    k.sb_latency = 3;
    k.uncorr = 0;
    return k;
  endfunction

  function automatic knobs_t random_knobs();
    knobs_t k = quiet_knobs();
    k.pick_ready = 40 + rnd(61);
    k.aw_ready = 30 + rnd(71);
    k.w_ready = 30 + rnd(71);
    k.ar_ready = 30 + rnd(71);
    k.b_delay = 1 + rnd(60);
    k.r_delay = 1 + rnd(60);
    k.b_err = 1;
    k.r_err = 1;
    k.line_rate = 10 + rnd(40);
    k.read_rate = 10 + rnd(40);
    k.dwr_rate = 2 + rnd(8);
    k.ird_rate = 2 + rnd(8);
    k.deny = 10 + rnd(20);
    k.sb_latency = 2 + rnd(4);
    return k;
  endfunction

  task automatic set_weights(int w0, int w1, int w2, int w3);
    int w[4] = '{w0, w1, w2, w3};
    for (int p = 0; p < NumPairs; p++) cfg[p].weight = 8'(w[p]);
  endtask

  // beat shares over windows against the weight shares
  task automatic measure_shares(string name, int windows);
    real wsum = 0.0;
    for (int p = 0; p < NumPairs; p++) wsum += real'(cfg[p].weight);
    for (int n = 0; n < windows; n++) begin
      longint unsigned total = 0;
      for (int p = 0; p < NumPairs; p++) win_beats[p] = 0;
      run(Window, 1'b1, 1'b0);
      for (int p = 0; p < NumPairs; p++) total += win_beats[p];
      for (int p = 0; p < NumPairs; p++) begin
        real share = real'(win_beats[p]) / real'(total);
        real target = real'(cfg[p].weight) / wsum;
        $display("%s window %0d: pair %0d weight %0d share %0.4f target %0.4f", name, n, p,
                 cfg[p].weight, share, target);
        if (share < 0.95 * target || share > 1.05 * target)
          fail($sformatf("%s: pair %0d share %0.4f outside 5%% of %0.4f", name, p, share, target));
      end
    end
  endtask

  task automatic measure_util(string name, int len_mode);
    kn = quiet_knobs();
    kn.line_backlog = 6;
    kn.len_mode = len_mode;
    kn.b_delay = 24;
    kn.sb_latency = 3;
    run(200, 1'b1, 1'b0);
    wait_cycles = 0;
    beat_cycles = 0;
    measuring   = 1;
    run(Window, 1'b1, 1'b0);
    measuring = 0;
    $display("%s: w beats in %0d of %0d cycles with committed data waiting (%0.2f%%)", name,
             beat_cycles, wait_cycles, 100.0 * real'(beat_cycles) / real'(wait_cycles));
    if (real'(beat_cycles) < 0.9 * real'(wait_cycles))
      fail($sformatf("%s: utilisation under 90%%", name));
    quiesce(name);
  endtask

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_drain: seed %0d, %0d pairs", seed, NumPairs);
    errors = 0;
    cycle = 0;
    first_checks = 0;
    traffic_lines = 1'b0;
    traffic_reads = 1'b0;
    check_first = 1'b0;
    max_wr_out = 0;
    max_rd_out = 0;
    lines_done = 0;
    dwr_done = 0;
    reads_done = 0;
    next_wr = 0;
    next_rd = 0;
    measuring = 0;
    for (int p = 0; p < NumPairs; p++) begin
      frd_cur[p] = -1;
      ird_cur[p] = -1;
      cfg[p] = '0;
      cfg[p].enable = 1'b1;
      cfg[p].weight = 8'd1;
      cfg[p].rd_credits = CreditW'(DefaultRdCredits);
      rd_open_max[p] = 0;
      ar_count[p] = 0;
      grant_wait_max[p] = 0;
    end
    overtakes = 0;
    uncorr_lines = 0;
    mask_drops = 0;
    aw_wait = 1'b0;
    favour = '0;
    set_firewall();
    fw_past[0] = fw;
    fw_past[1] = fw;
    kn = quiet_knobs();
    mgr_rsp = '0;
    cand_valid = '0;
    cand = '0;
    pick_ready = 1'b0;
    line_valid = 1'b0;
    line = '0;
    dwr_valid = '0;
    dwr = '0;
    frd_valid = '0;
    frd = '0;
    ird_valid = '0;
    ird = '0;
    model_reset();
    rst_n = 1'b0;
    early_rst_n = 1'b0;
    b_cur = 0;
    r_cur = 0;

    // requests presented in reset are taken in the first cycle after it
    repeat (3) @(negedge clk);
    add_line(0);
    frd_cur[0] = add_read(0, 0);
    @(negedge clk);
    early_rst_n = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    check_first = 1'b1;
    quiesce("first cycle after reset");
    if (first_checks != 1) fail("the first-cycle check after reset did not run");

    // directed firewall: every kind of region, reads and writes
    kn = quiet_knobs();
    kn.deny = 50;
    kn.line_rate = 30;
    kn.read_rate = 30;
    kn.dwr_rate = 10;
    kn.ird_rate = 10;
    run(3000, 1'b1, 1'b1);
    quiesce("firewall");
    if (drops_seen == 0 || rd_drops_seen == 0) fail("firewall phase refused nothing");

    // random traffic with backpressure, errors and out-of-order answers
    for (int n = 0; n < 4; n++) begin
      kn = random_knobs();
      run(5000, 1'b1, 1'b1);
      quiesce($sformatf("random %0d", n));
    end
    if (b_errs_seen == 0) fail("no error response was recorded");
    if (ooo_b == 0 || ooo_r == 0) fail("no out-of-order responses were given");

    // reset in mid-traffic
    for (int n = 0; n < 2; n++) begin
      kn = random_knobs();
      run(1000 + rnd(2000), 1'b1, 1'b1);
      apply_reset(2 + rnd(4));
      run(3000, 1'b1, 1'b1);
      quiesce($sformatf("reset in traffic %0d", n));
    end

    if (first_checks != 3) fail("first-cycle checks after the resets did not run");

    // every write and read tracker in use
    kn = quiet_knobs();
    kn.line_backlog = 4;
    kn.len_mode = 3;
    kn.read_rate = 100;
    kn.b_delay = 400;
    kn.r_delay = 400;
    run(3000, 1'b1, 1'b1);
    quiesce("trackers");
    $display("trackers: most outstanding %0d writes, %0d reads", max_wr_out, max_rd_out);
    if (max_wr_out != MgrWrites || max_rd_out != MgrReads)
      fail("the tracker limits were not reached");

    // read credits
    kn = quiet_knobs();
    kn.read_rate = 100;
    kn.ird_rate = 30;
    kn.r_delay = 200;
    for (int p = 0; p < NumPairs; p++) cfg[p].rd_credits = CreditW'(1 + p * 2);
    for (int p = 0; p < NumPairs; p++) rd_open_max[p] = 0;
    run(4000, 1'b0, 1'b1);
    for (int p = 0; p < NumPairs; p++) begin
      $display("credits: pair %0d limit %0d, most held %0d", p, cfg[p].rd_credits, rd_open_max[p]);
      if (rd_open_max[p] != int'(cfg[p].rd_credits))
        fail($sformatf("pair %0d never reached its credits", p));
    end
    quiesce("credits");
    for (int p = 0; p < NumPairs; p++) cfg[p].rd_credits = CreditW'(DefaultRdCredits);

    // read round robin with equal credits and every pair asking
    kn = quiet_knobs();
    kn.read_rate = 100;
    kn.r_delay = 4;
    for (int p = 0; p < NumPairs; p++) cfg[p].rd_credits = CreditW'(4);
    for (int p = 0; p < NumPairs; p++) ar_count[p] = 0;
    run(4000, 1'b0, 1'b1);
    for (int p = 0; p < NumPairs; p++)
    $display("read round robin: pair %0d issued %0d reads", p, ar_count[p]);
    quiesce("read round robin");
    for (int p = 0; p < NumPairs; p++) cfg[p].rd_credits = CreditW'(DefaultRdCredits);

    // weighted shares with every pair backlogged
    if (NumPairs < 2) fail("the share test needs at least two pairs");
    kn = quiet_knobs();
    kn.line_backlog = 6;
    kn.len_mode = 1;
    set_weights(4, 2, 1, 1);
    run(500, 1'b1, 1'b0);
    measure_shares("shares 4:2:1:1 full lines", 3);
    quiesce("shares 4:2:1:1");
    kn.line_backlog = 6;
    kn.len_mode = 2;
    set_weights(8, 3, 5, 1);
    run(500, 1'b1, 1'b0);
    measure_shares("shares 8:3:5:1 mixed lines", 3);
    quiesce("shares 8:3:5:1");
    kn.line_backlog = 6;
    kn.len_mode = 0;
    kn.pick_ready = 70;
    kn.aw_ready = 80;
    kn.w_ready = 80;
    set_weights(1, 1, 2, 4);
    run(500, 1'b1, 1'b0);
    measure_shares("shares 1:1:2:4 random lines, backpressure", 3);
    quiesce("shares 1:1:2:4");
    set_weights(1, 1, 1, 1);

    // turns against heavy pairs, for the wait bound
    kn = quiet_knobs();
    kn.line_backlog = 6;
    kn.len_mode = 1;
    set_weights(1, 40 + rnd(200), 40 + rnd(200), 40 + rnd(200));
    for (int p = 0; p < NumPairs; p++) grant_wait_max[p] = 0;
    run(6000, 1'b1, 1'b0);
    for (int p = 0; p < NumPairs; p++)
    $display("turns against heavy pairs: pair %0d weight %0d waited at most %0d of %0d cycles", p,
             cfg[p].weight, grant_wait_max[p], grant_bound(p));
    quiesce("turns against heavy pairs");
    set_weights(1, 1, 1, 1);

    // write beat utilisation with a ready memory
    measure_util("utilisation, full lines", 1);
    measure_util("utilisation, random lines", 0);
    measure_util("utilisation, one-beat lines", 3);

    // borrowed lines while a pair is starved, against the quota section's bound with committed lines
    if (NumPairs >= 2) begin
      int borrowers;
      int total;
      int latency;
      int start;
      int bound;
      int left;
      kn = quiet_knobs();
      kn.line_backlog = 6;
      kn.len_mode = 1;
      latency = 20 + rnd(200);
      kn.b_delay = latency;
      borrowers = 1 + rnd(2);
      set_weights(1, (borrowers > 1) ? 1 : 255, 255, 255);
      run(600, 1'b1, 1'b0);
      total = 0;
      for (int p = 0; p < borrowers; p++) begin
        int lines = 16 + rnd(112);
        for (int n = 0; n < lines; n++) add_line(p);
        total += lines;
      end
      @(negedge clk);
      for (int p = 0; p < borrowers; p++) debt[p] = lines_q[p].size();
      start = cycle;
      bound = 4 * total + ((total + 31) / 32 + 3) * latency + 512;
      do begin
        run(1, 1'b1, 1'b0);
        left = 0;
        for (int p = 0; p < borrowers; p++) left += debt[p];
      end while (left > 0 && cycle - start <= bound);
      $display("borrowed lines: %0d of %0d pairs returned in %0d cycles, latency %0d, bound %0d",
               total, borrowers, cycle - start, latency, bound);
      if (left > 0) fail($sformatf("%0d borrowed lines left after %0d cycles", left, bound));
      $display("borrowed lines: %0d picks of other pairs while borrowers waited", overtakes);
      if (overtakes > 2) fail("other pairs were picked ahead of the borrowers");
      quiesce("borrowed lines");
      set_weights(1, 1, 1, 1);
    end

    // a firewall change while the port holds lines the drain has taken
    begin
      int pair;
      int held;
      int drops_before;
      kn = quiet_knobs();
      kn.line_backlog = 6;
      kn.aw_ready = 0;
      pair = rnd(NumPairs);
      run(300, 1'b1, 1'b0);
      drops_before = drops_seen;
      held = revoke_lines(pair);
      run(4, 1'b1, 1'b0);
      kn.aw_ready = 100;
      run(500, 1'b1, 1'b0);
      quiesce("firewall change");
      $display("firewall change: pair %0d, %0d lines held by the drain refused, %0d refused in all",
               pair, held, drops_seen - drops_before);
      if (held == 0) fail("the drain held no line of the pair at the firewall change");
      set_firewall();
    end

    // uncorrectable words in lines from the store buffer
    kn = random_knobs();
    kn.uncorr = 30;
    run(5000, 1'b1, 1'b1);
    quiesce("uncorrectable words");
    $display("uncorrectable words: %0d lines, %0d freed with nothing to write", uncorr_lines,
             mask_drops);
    if (uncorr_lines == 0 || mask_drops == 0) fail("no line with an uncorrectable word drained");

    for (int p = 0; p < NumPairs; p++)
    $display("turns: pair %0d waited at most %0d counted cycles", p, grant_wait_max[p]);

    $display(
        "%0d lines and %0d device writes drained, %0d refused, %0d reads answered, %0d refused, %0d error responses",
        lines_done, dwr_done, drops_seen, reads_done, rd_drops_seen, b_errs_seen);
    finish();
  end

endmodule
