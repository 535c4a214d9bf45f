module tb_capture_env
  import eb_pkg::*;
#(
    parameter bit Checker = 1'b0
) (
    input  logic clk,
    output bit   done,
    output int   errors
);

  localparam pair_t Pair = '0;

  logic      rst_n;
  // the ready registers leave reset a cycle ahead, as behind the block's reset synchronizer
  logic      early_rst_n;
  core_req_t req;
  core_rsp_t rsp;
  fw_table_t fw;
  domain_t   domain;
  epoch_t    epoch;
  logic      retire_ok;
  logic      retire_any;
  // the values of the next cycle, which the ready registers are formed from
  logic      retire_ok_nx;
  logic      retire_any_nx;
  logic      issued_nx;
  // the checker's permission from the main copies
  bit        copy_ok;
  logic      halt_nx;
  logic      fence_clear_nx;
  bit        held_model;
  bit        held_model2;
  bit        margin_exp;
  logic      halt;
  logic      fence_clear;
  logic      front_clear;
  logic      front_clear_nx;
  logic      store_close;
  logic      idle;
  logic      close_front;
  logic      read_behind;
  logic      close_margin;
  logic      sb_head_valid;
  sb_head_t  sb_head;
  logic      sb_perm;
  logic      sb_wait;
  logic      sb_wr_valid;
  sb_wr_t    sb_wr;
  logic      sb_wr_ready;
  logic      sb_ready_nx;
  logic      cmp_ok_nx;
  logic      io_ok_nx;
  logic      discard;
  // main copies in the skew fifo, of the checker's epoch and of the next one behind them
  int        skew;
  int        skew_ahead;
  line_addr_t sb_line;
  epoch_t    sb_epoch;
  logic      cmp_wr_valid;
  cmp_wr_t   cmp_wr;
  logic      cmp_wr_ready;
  logic      cmp_wr_wait;
  logic      cmp_rd_valid;
  cmp_rd_t   cmp_rd;
  logic      cmp_rd_ready;
  logic      repl_r_valid;
  repl_r_t   repl_r;
  logic      repl_b_valid;
  repl_b_t   repl_b;
  logic      chk_r_valid;
  core_r_t   chk_r;
  logic      chk_r_ready;
  logic      chk_b_valid;
  core_b_t   chk_b;
  logic      chk_b_ready;
  logic      fwd_req_valid;
  rd_req_t   fwd_req;
  logic      fwd_req_ready;
  logic      fwd_rsp_valid;
  rd_rsp_t   fwd_rsp;
  logic      fwd_rsp_ready;
  logic      io_req_valid;
  io_req_t   io_req;
  logic      io_req_ready;
  logic      io_rsp_valid;
  io_rsp_t   io_rsp;
  logic      io_rsp_ready;
  err_evt_t  err;

  eb_capture #(
      .Pair   (Pair),
      .Checker(Checker)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .early_rst_ni   (early_rst_n),
      .axi_req_i      (req),
      .axi_rsp_o      (rsp),
      .fw_i           (fw),
      .domain_i       (domain),
      .epoch_i        (epoch),
      .retire_ok_i    (retire_ok),
      .retire_any_i   (retire_any),
      .retire_ok_next_i(retire_ok_nx),
      .retire_any_next_i(retire_any_nx),
      .issued_next_i  (issued_nx),
      .halt_i         (halt),
      .halt_next_i    (halt_nx),
      .discard_i      (discard),
      .fence_clear_i  (fence_clear),
      .fence_clear_next_i(fence_clear_nx),
      .front_clear_i  (front_clear),
      .front_clear_next_i(front_clear_nx),
      .store_close_i  (store_close),
      .idle_o         (idle),
      .close_front_o  (close_front),
      .read_behind_o  (read_behind),
      .close_margin_o (close_margin),
      .sb_head_valid_o(sb_head_valid),
      .sb_head_o      (sb_head),
      .sb_perm_o      (sb_perm),
      .sb_wait_o      (sb_wait),
      .sb_wr_valid_o  (sb_wr_valid),
      .sb_wr_o        (sb_wr),
      .sb_wr_ready_i  (sb_wr_ready),
      .sb_wr_line_i   (sb_line),
      .sb_wr_epoch_i  (sb_epoch),
      .sb_wr_ready_next_i(sb_ready_nx),
      .cmp_wr_valid_o (cmp_wr_valid),
      .cmp_wr_o       (cmp_wr),
      .cmp_wr_ready_i (cmp_wr_ready),
      .cmp_wr_wait_o  (cmp_wr_wait),
      .cmp_room_i     (cmp_ok_nx),
      .cmp_room_next_i(cmp_ok_nx),
      .cmp_atom_room_next_i(cmp_ok_nx),
      .cmp_skew_count_i(SkewCntW'(skew)),
      .cmp_skew_total_i(SkewCntW'(skew + skew_ahead)),
      .cmp_rd_valid_o (cmp_rd_valid),
      .cmp_rd_o       (cmp_rd),
      .cmp_rd_ready_i (cmp_rd_ready),
      .repl_r_valid_o (repl_r_valid),
      .repl_r_o       (repl_r),
      .repl_b_valid_o (repl_b_valid),
      .repl_b_o       (repl_b),
      .chk_r_valid_i  (chk_r_valid),
      .chk_r_i        (chk_r),
      .chk_r_ready_o  (chk_r_ready),
      .chk_b_valid_i  (chk_b_valid),
      .chk_b_i        (chk_b),
      .chk_b_ready_o  (chk_b_ready),
      .fwd_req_valid_o(fwd_req_valid),
      .fwd_req_o      (fwd_req),
      .fwd_req_ready_i(fwd_req_ready),
      .fwd_rsp_valid_i(fwd_rsp_valid),
      .fwd_rsp_i      (fwd_rsp),
      .fwd_rsp_ready_o(fwd_rsp_ready),
      .io_req_valid_o (io_req_valid),
      .io_req_o       (io_req),
      .io_req_ready_i (io_req_ready),
      .io_dw_ready_next_i(io_ok_nx),
      .io_atom_ready_next_i(io_ok_nx),
      .io_rsp_valid_i (io_rsp_valid),
      .io_rsp_i       (io_rsp),
      .io_rsp_ready_o (io_rsp_ready),
      .err_o          (err)
  );

  // The checker may also go on while its limit is issued and the skew fifo holds main copies for
  // the beat in its register, a beat of this cycle and one more. The tb's count is taken as the
  // unit sees it at the edge.
  always @(posedge clk or negedge early_rst_n) begin
    if (!early_rst_n) begin
      copy_ok <= 1'b0;
    end else begin
      copy_ok <= Checker && issued_nx && !halt_nx && !fence_clear_nx &&
          (skew >= int'(cmp_wr_valid && cmp_wr_ready) + int'(rsp.w_ready) + 1);
    end
  end

  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  task automatic fail(string msg);
    $error("%s: %s", Checker ? "checker" : "main", msg);
    errors++;
  endtask

  // reference model
  typedef struct {
    req_class_e cls;
    axi_resp_e  resp;
    err_kind_e  err;
  } verdict_t;

  function automatic verdict_t classify(addr_t addr, logic [7:0] len, logic [2:0] size,
                                        axi_burst_e burst, bit atomic);
    verdict_t v;
    int hit;
    bit legal;
    hit = -1;
    for (int r = NumRegions - 1; r >= 0; r--) begin
      if (fw[r].en && addr[AddrW-1:12] >= fw[r].base && addr[AddrW-1:12] <= fw[r].limit) hit = r;
    end
    legal = (burst == BurstIncr || burst == BurstWrap) && len <= 3 && size <= 4 &&
            (len == 0 || size == 4);
    if (burst == BurstIncr) legal &= (int'(addr[5:4]) + int'(len)) <= 3;
    if (burst == BurstWrap) legal &= (len == 1 || len == 3) && addr[3:0] == 0;
    legal &= !atomic || len == 0;
    v.cls  = ClsCache;
    v.resp = RespOkay;
    v.err  = ErrNone;
    if (hit < 0) begin
      v.resp = RespDecErr;
      v.err  = ErrDecode;
    end else if (!fw[hit].allow[domain]) begin
      v.resp = RespSlvErr;
      v.err  = ErrFirewall;
    end else if (!legal) begin
      v.resp = RespSlvErr;
      v.err  = ErrBurst;
    end
    if (hit >= 0) begin
      if (atomic) v.cls = fw[hit].shared ? ClsAtomShared : ClsAtomPriv;
      else if (fw[hit].device) v.cls = ClsDevice;
    end
    return v;
  endfunction

  function automatic addr_t beat_address(addr_t a, int len, axi_burst_e burst, int i);
    addr_t line;
    int bytes;
    addr_t base;
    if (i == 0) return a;
    if (burst == BurstWrap) begin
      bytes = (len + 1) * 16;
      base  = a & ~addr_t'(bytes - 1);
      return base + addr_t'((int'(a - base) + 16 * i) % bytes);
    end
    line = a & ~addr_t'(63);
    return line + addr_t'(16 * (int'(a[5:4]) + i));
  endfunction

  // stimulus
  typedef struct {
    core_aw_t aw;
    axi_w_t   w[$];
    verdict_t v;
    int       ordinal;
  } wreq_t;

  typedef struct {
    core_ar_t ar;
    verdict_t v;
    int       ordinal;
  } rreq_t;

  wreq_t aw_list[$];
  rreq_t ar_list[$];
  int    aw_idx;
  int    w_burst;
  int    w_beat;
  int    ar_idx;
  int    legal_writes;
  int    legal_reads;

  function automatic addr_t pick_addr(bit device_ok);
    int tries;
    if (chance(75)) begin
      for (tries = 0; tries < 20; tries++) begin
        int r;
        r = rnd(0, NumRegions - 1);
        if (fw[r].en && (device_ok || !fw[r].device)) begin
          logic [27:0] page;
          page = fw[r].base + 28'($urandom % (int'(fw[r].limit - fw[r].base) + 1));
          return {page, 12'($urandom)};
        end
      end
    end
    return {$urandom, $urandom};
  endfunction

  task automatic shape(ref addr_t a, ref logic [7:0] len, ref logic [2:0] size,
                       ref axi_burst_e burst, input bit legal_only);
    if (legal_only || chance(85)) begin
      size = 3'd4;
      if (chance(50)) begin
        burst = BurstIncr;
        len = 8'(rnd(0, 3));
        a[5:4] = 2'(rnd(0, 3 - int'(len)));
        if (len != 0) a[3:0] = chance(70) ? 4'h0 : a[3:0];
        if (len == 0 && chance(40)) size = 3'(rnd(0, 3));
      end else begin
        burst = BurstWrap;
        len = chance(50) ? 8'd1 : 8'd3;
        a[3:0] = 4'h0;
      end
    end else begin
      case (rnd(
          0, 3
      ))
        0: begin
          burst = BurstFixed;
          len   = 8'(rnd(0, 3));
          size  = 3'd4;
        end
        1: begin
          burst = BurstIncr;
          len = 8'(rnd(4, 9));
          size = 3'd4;
          a[5:0] = 6'h0;
        end
        2: begin
          burst = BurstIncr;
          len = 8'(rnd(1, 3));
          size = 3'd4;
          a[5:4] = 2'd3;
        end
        default: begin
          burst = BurstIncr;
          len = 8'(rnd(1, 3));
          size = 3'(rnd(0, 3));
          a[5:4] = 2'd0;
        end
      endcase
    end
  endtask

  task automatic add_write(bit legal_only, bit device_ok, bit atomic,
                           logic [AtopW-1:0] atop = 6'h20);
    wreq_t q;
    addr_t a;
    logic [7:0] len;
    logic [2:0] size;
    axi_burst_e burst;
    a = pick_addr(device_ok);
    shape(a, len, size, burst, legal_only);
    // an atomic of a legal stream has one beat
    if (atomic && legal_only) begin
      len   = '0;
      burst = BurstIncr;
    end
    q.aw = '0;
    q.aw.id = core_id_t'(rnd(0, 3));
    q.aw.addr = a;
    q.aw.len = len;
    q.aw.size = size;
    q.aw.burst = burst;
    q.aw.cache = 4'($urandom);
    q.aw.prot = 3'($urandom);
    q.aw.user = atomic ? atop : '0;
    for (int i = 0; i <= int'(len); i++) begin
      axi_w_t w;
      w.data = {$urandom, $urandom, $urandom, $urandom};
      w.strb = strb_t'($urandom);
      w.last = (i == int'(len));
      q.w.push_back(w);
    end
    q.v = classify(a, len, size, burst, atomic);
    q.ordinal = -1;
    aw_list.push_back(q);
  endtask

  // one legal cacheable store of a single INCR beat
  task automatic add_single_write();
    add_write(1, 0, 0);
    aw_list[$].aw.len = '0;
    aw_list[$].aw.burst = BurstIncr;
    aw_list[$].w = '{aw_list[$].w[0]};
    aw_list[$].w[0].last = 1'b1;
    aw_list[$].v = classify(aw_list[$].aw.addr, '0, aw_list[$].aw.size, BurstIncr, 0);
  endtask

  task automatic add_read(bit legal_only, bit device_ok);
    rreq_t q;
    addr_t a;
    logic [7:0] len;
    logic [2:0] size;
    axi_burst_e burst;
    a = pick_addr(device_ok);
    shape(a, len, size, burst, legal_only);
    q.ar = '0;
    q.ar.id = core_id_t'(rnd(0, 3));
    q.ar.addr = a;
    q.ar.len = len;
    q.ar.size = size;
    q.ar.burst = burst;
    q.ar.cache = 4'($urandom);
    q.ar.prot = 3'($urandom);
    q.v = classify(a, len, size, burst, 0);
    q.ordinal = -1;
    ar_list.push_back(q);
  endtask

  // expected responses
  typedef struct {
    int        burst;
    axi_resp_e resp;
    bit        halted;
  } bexp_t;

  typedef struct {
    int        beats;
    int        got;
    axi_resp_e resp;
    bit        local_rsp;
    bit        halted;
    int        ordinal;
    bit        by_write;
    cmp_rd_t   rec;
    core_r_t   data[$];
  } rexp_t;

  bexp_t b_exp[16][$];
  rexp_t r_exp[16][$];
  bit    w_done[$];

  // sbuf and compare beats in acceptance order
  typedef struct {
    addr_t     addr;
    axi_w_t    w;
    req_attr_t attr;
  } beat_exp_t;

  beat_exp_t beat_exp         [$];

  // checker beats wait a cycle or more before they reach compare
  typedef struct {
    beat_exp_t e;
    epoch_t    epoch;
    bit        last;
    core_id_t  id;
    bit        returns;
  } chk_exp_t;

  chk_exp_t chk_exp[$];
  int        wr_beats_checked;
  int        rd_recs_checked;

  // reads waiting in the fwd model, and checker responses owed by the compare model
  typedef struct {
    core_id_t id;
    int       beats;
    logic     gen;
  } fwd_job_t;

  fwd_job_t fwd_jobs   [$];
  int       fwd_beat;
  fwd_job_t chk_r_jobs [$];
  int       chk_r_beat;
  core_id_t chk_b_jobs [$];
  typedef struct {io_req_t req;} io_job_t;
  io_req_t  io_jobs         [$];
  int       io_beat;
  int       io_writes;

  err_evt_t err_exp         [$];
  logic     gen;
  int       rd_seq;
  int       wr_seq;

  // policy
  int       retire_pct;
  int       issue_pct;
  int       ahead_pct;
  int       advance_pct;
  int       sb_pct;
  int       cmp_pct;
  int       fwd_req_pct;
  int       rsp_pct;
  int       rready_pct;
  int       bready_pct;
  int       io_pct;
  int       aw_pct;
  int       ar_pct;
  int       w_pct;
  int       front_pct;
  bit       in_order;
  // the checker's write wait as the compare sees it, a cycle after the port
  bit       wait_model;
  int       store_close_pct;
  bit       fwd_pause;

  task automatic clear_model();
    aw_list.delete();
    ar_list.delete();
    aw_idx  = 0;
    w_burst = 0;
    w_beat  = 0;
    ar_idx  = 0;
    foreach (b_exp[i]) b_exp[i].delete();
    foreach (r_exp[i]) r_exp[i].delete();
    beat_exp.delete();
    fwd_jobs.delete();
    fwd_beat = 0;
    chk_r_jobs.delete();
    chk_r_beat = 0;
    chk_b_jobs.delete();
    io_jobs.delete();
    io_beat = 0;
    err_exp.delete();
    chk_exp.delete();
    rd_seq = 0;
    wr_seq = 0;
  endtask

  bit aw_fired;
  bit w_fired;
  bit ar_fired;
  bit fwd_rsp_fired;
  bit chk_r_fired;
  bit chk_b_fired;
  bit io_rsp_fired;

  function automatic bit w_available();
    return w_burst < aw_idx;
  endfunction

  task automatic drive();
    if (!req.aw_valid || aw_fired) begin
      req.aw_valid = (aw_idx < aw_list.size()) && (!in_order || w_burst == aw_idx) &&
          chance(aw_pct) && !halt;
      if (req.aw_valid) req.aw = aw_list[aw_idx].aw;
    end
    if (!req.w_valid || w_fired) begin
      req.w_valid = (w_available() || (in_order && req.aw_valid && w_burst == aw_idx)) &&
          chance(w_pct);
      if (req.w_valid) req.w = aw_list[w_burst].w[w_beat];
    end
    if (!req.ar_valid || ar_fired) begin
      req.ar_valid = (ar_idx < ar_list.size()) && chance(ar_pct) && !halt;
      if (req.ar_valid) req.ar = ar_list[ar_idx].ar;
    end
    req.r_ready = chance(rready_pct);
    req.b_ready = chance(bready_pct);
    retire_ok = retire_ok_nx;
    retire_any = retire_any_nx;
    retire_ok_nx = chance(retire_pct) && !halt_nx;
    // near the limit only the permission for an unmoved count is given
    retire_any_nx = retire_ok_nx && (retire_pct >= 100 || chance(50));
    issued_nx = Checker && chance(issue_pct) && !halt_nx;
    // the store buffer shows a requested line in its gather register after a while
    if (sb_head_valid && chance(sb_pct)) begin
      sb_line  = sb_head.addr[AddrW-1:LineOffW];
      sb_epoch = sb_head.epoch;
    end
    // the store buffer, compare and io give their readiness a cycle ahead
    sb_wr_ready = sb_ready_nx;
    sb_ready_nx = chance(sb_pct);
    if (Checker) begin
      // once the main core has gone on to the next epoch its copies stay behind the checker's
      if (skew + skew_ahead < SkewDepth && chance(cmp_pct)) begin
        if (skew_ahead > 0 || chance(ahead_pct)) skew_ahead++;
        else skew++;
      end
      // the checker reaches the next epoch with nothing of its own in flight
      if (skew == 0 && skew_ahead > 0 && chk_exp.size() == 0 && !rsp.w_ready &&
          chance(advance_pct)) begin
        skew = skew_ahead;
        skew_ahead = 0;
      end
      cmp_wr_ready = skew + skew_ahead > 0;
      cmp_ok_nx = 0;
    end else begin
      cmp_wr_ready = cmp_ok_nx;
      cmp_ok_nx = chance(cmp_pct);
    end
    cmp_rd_ready = chance(cmp_pct);
    fwd_req_ready = chance(fwd_req_pct);
    io_req_ready = io_ok_nx;
    io_ok_nx = chance(io_pct);
    // the epoch unit moves the store close only while no write stands at the port, or through a
    // limit write, which also takes the retire permission away. The front comes from the count
    // of two cycles before, so it may still move in the first two cycles of a write.
    begin
      bit free;
      bit front_free;
      free = !(req.aw_valid || req.w_valid || aw_idx > w_burst) || !retire_ok;
      front_free = free || !(held_model && held_model2);
      front_clear = front_clear_nx;
      if (front_free || !front_clear_nx) front_clear_nx = Checker || chance(front_pct);
      if (store_close_pct >= 0 && chance(10) && (free || store_close))
        store_close = !Checker && chance(store_close_pct);
    end

    // fwd answers in request order
    if (!fwd_rsp_valid || fwd_rsp_fired) begin
      fwd_rsp_valid = (fwd_jobs.size() != 0) && chance(rsp_pct) && !fwd_pause;
      if (fwd_rsp_valid) begin
        fwd_rsp.id   = fwd_jobs[0].id;
        fwd_rsp.data = {$urandom, $urandom, $urandom, $urandom};
        fwd_rsp.resp = chance(5) ? RespSlvErr : RespOkay;
        fwd_rsp.last = (fwd_beat == fwd_jobs[0].beats - 1);
        fwd_rsp.gen  = fwd_jobs[0].gen;
      end
    end
    if (!chk_r_valid || chk_r_fired) begin
      chk_r_valid = (chk_r_jobs.size() != 0) && chance(rsp_pct);
      if (chk_r_valid) begin
        chk_r.id   = chk_r_jobs[0].id;
        chk_r.data = {$urandom, $urandom, $urandom, $urandom};
        chk_r.resp = RespOkay;
        chk_r.last = (chk_r_beat == chk_r_jobs[0].beats - 1);
      end
    end
    if (!chk_b_valid || chk_b_fired) begin
      chk_b_valid = (chk_b_jobs.size() != 0) && chance(rsp_pct);
      if (chk_b_valid) chk_b = '{id: chk_b_jobs[0], resp: RespOkay};
    end
    if (!io_rsp_valid || io_rsp_fired) begin
      io_rsp_valid = (io_jobs.size() != 0) && chance(rsp_pct);
      if (io_rsp_valid) begin
        io_rsp = '0;
        io_rsp.is_b = (io_jobs[0].kind inside {IoDevWrite, IoAtomPriv, IoAtomShared, IoExclWrite});
        io_rsp.id = io_jobs[0].id;
        io_rsp.data = {$urandom, $urandom, $urandom, $urandom};
        io_rsp.resp = RespOkay;
        io_rsp.last = io_rsp.is_b || (io_beat == int'(io_jobs[0].len));
        io_rsp.gen = io_jobs[0].gen;
      end
    end
  endtask

  // checks, once a cycle
  task automatic observe();
    bit aw_f;
    bit w_f;
    bit held_now;
    bit ar_f;
    bit sb_f;
    bit cw_f;
    bit cr_f;
    bit fq_f;
    bit io_f;
    bit io_wr_f;
    aw_f = req.aw_valid && rsp.aw_ready;
    w_f = req.w_valid && rsp.w_ready;
    held_now = (req.aw_valid || req.w_valid || aw_idx > w_burst) && !(w_f && req.w.last);
    ar_f = req.ar_valid && rsp.ar_ready;
    sb_f = sb_wr_valid && sb_wr_ready;
    cw_f = cmp_wr_valid && cmp_wr_ready;
    cr_f = cmp_rd_valid && cmp_rd_ready;
    fq_f = fwd_req_valid && fwd_req_ready;
    io_f = io_req_valid && io_req_ready;
    io_wr_f = io_f && (io_req.kind inside {IoDevWrite, IoExclWrite, IoAtomShared, IoAtomPriv});
    aw_fired = aw_f;
    w_fired = w_f;
    ar_fired = ar_f;
    fwd_rsp_fired = fwd_rsp_valid && fwd_rsp_ready;
    chk_r_fired = chk_r_valid && chk_r_ready;
    chk_b_fired = chk_b_valid && chk_b_ready;
    io_rsp_fired = io_rsp_valid && io_rsp_ready;
    if (!rst_n) begin
      if (rsp.aw_ready || rsp.w_ready || rsp.ar_ready) fail("a ready is high in reset");
      held_model = 0;
      held_model2 = 0;
      margin_exp = 0;
      wait_model = 0;
      if (cmp_wr_wait) fail("write wait raised in reset");
      return;
    end

    // a w beat presented and not taken, or a checker's queued aw with no beat taken, outside a
    // halt; a main core's queued aw alone waits for the core's own beat, not for the block
    if (cmp_wr_wait !== wait_model)
      fail($sformatf("write wait %0b, expected %0b", cmp_wr_wait, wait_model));
    wait_model = !halt && (req.w_valid || (Checker && aw_idx > w_burst)) && !w_f;

    // a write that stood at the port in the last cycle holds the count (rule K2)
    if (held_model && !dut.held_q) fail("count not held behind an open write");
    held_model2 = held_model;
    held_model = held_now;

    // never a close in front at the front itself, and never from the checker; a request that
    // has just come may close for one cycle, since its count may have moved
    if (close_front && ((front_clear && dut.held2_q) || Checker))
      fail("close_front at the front of the epoch");

    // gating by retire_ok, and by the permission for a moved count where nothing held it
    if (!retire_ok && !copy_ok && !halt && (rsp.aw_ready || rsp.w_ready))
      fail("write accepted without retire_ok");
    if (!retire_any && !copy_ok && !halt && !dut.held2_q && (rsp.aw_ready || rsp.w_ready))
      fail("write accepted for a count that may have moved");
    if (!retire_ok && !halt && !Checker && (cw_f || sb_f)) fail("write beat sent without retire_ok");
    if (halt && (sb_f || cw_f || cr_f || fq_f || io_f)) fail("request sent on during halt");

    // write address
    if (aw_f) begin
      wreq_t q;
      q = aw_list[aw_idx];
      if (halt) begin
        b_exp[q.aw.id].push_back('{burst: aw_idx, resp: RespOkay, halted: 1});
      end else begin
        b_exp[q.aw.id].push_back('{burst: aw_idx, resp: q.v.resp, halted: 0});
        if (q.v.err == ErrNone) begin
          for (int i = 0; i <= int'(q.aw.len); i++) begin
            beat_exp.push_back('{addr: beat_address(q.aw.addr, int'(q.aw.len), q.aw.burst, i),
                               w: q.w[i],
                               attr: '{
                                   cls: q.v.cls,
                                   atop: q.aw.user,
                                   lock: q.aw.lock,
                                   cache: q.aw.cache,
                                   prot: q.aw.prot,
                                   size: q.aw.size,
                                   burst: q.aw.burst,
                                   len: q.aw.len
                               }
                               });
          end
        end
      end
      w_done.push_back(0);
      aw_idx++;
    end

    // write beats, sbuf and compare in one acceptance
    if (close_margin !== (margin_exp && !halt))
      fail($sformatf("close_margin %0b, expected %0b a cycle after the last beat of a device write",
                     close_margin, margin_exp && !halt));
    margin_exp = 0;
    if (w_f) begin
      wreq_t q;
      q = aw_list[w_burst];
      margin_exp = !halt && q.v.err == ErrNone && !Checker && q.v.cls == ClsDevice
          && w_beat == int'(q.aw.len);
      if (!halt && q.v.err != ErrNone && !b_exp_halted(w_burst) && e_last(w_burst, w_beat)) begin
        err_exp.push_back('{valid: 1, kind: q.v.err, pair: Pair, addr: q.aw.addr, default: '0});
      end
      if (!halt && q.v.err == ErrNone && !b_exp_halted(w_burst)) begin
        bit to_sb;
        to_sb = !Checker && q.v.cls == ClsCache;
        if (!Checker && (!cw_f || (to_sb && !sb_f) || (!to_sb && sb_f))) begin
          fail($sformatf("w beat accepted with sbuf %0b compare %0b", sb_f, cw_f));
        end
        if (!Checker && !to_sb && !io_f) fail("device write beat accepted without io");
        if (!front_clear && w_beat == 0 &&
            (q.v.cls == ClsAtomShared || (q.v.cls == ClsCache && store_close))) begin
          fail("write that closes in front accepted away from the front of its epoch");
        end
        if (beat_exp.size() == 0) begin
          fail("unexpected write beat");
        end else if (Checker) begin
          chk_exp.push_back('{e: beat_exp.pop_front(), epoch: epoch, last: e_last(w_burst, w_beat),
                              id: q.aw.id, returns: q.aw.user[AtopW-1]});
        end else begin
          beat_exp_t e;
          e = beat_exp.pop_front();
          if (cw_f) wr_beats_checked++;
          if (cw_f && (cmp_wr.addr != e.addr || cmp_wr.data != e.w.data || cmp_wr.strb != e.w.strb ||
                       cmp_wr.last != e.w.last || cmp_wr.attr != e.attr || cmp_wr.epoch != epoch)) begin
            fail(
                $sformatf(
                "compare beat %p, expected addr %h attr %p epoch %0d", cmp_wr, e.addr, e.attr, epoch
                ));
          end
          if (sb_f && (sb_wr.addr != e.addr || sb_wr.data != e.w.data || sb_wr.strb != e.w.strb ||
                       sb_wr.epoch != epoch)) begin
            fail($sformatf("sbuf beat addr %h, expected %h", sb_wr.addr, e.addr));
          end
          if (io_f && (io_req.addr != e.addr || io_req.data != e.w.data ||
                       io_req.kind != io_write_kind(
                  q
              ))) begin
            fail("io write beat differs");
          end
          if (io_f && e.w.last) begin
            // the r beat of an atomic that returns a value is answered first, as a one-beat read
            if (q.aw.user[AtopW-1]) begin
              io_req_t rj;
              rj = io_req;
              rj.kind = IoDevRead;
              rj.len = '0;
              io_jobs.push_back(rj);
            end
            io_jobs.push_back(io_req);
          end
        end
      end else if (sb_f || (cw_f && !Checker) || io_wr_f) begin
        fail("a dropped or failing write beat reached sbuf, compare or io");
      end
      if (e_last(w_burst, w_beat) && q.aw.user[AtopW-1]) begin
        rexp_t e;
        bit dropped;
        dropped = halt || b_exp_halted(w_burst);
        e.beats = 1;
        e.got = 0;
        e.resp = dropped ? RespOkay : q.v.resp;
        e.local_rsp = dropped || q.v.err != ErrNone;
        e.halted = dropped;
        e.ordinal = aw_ordinal(w_burst);
        e.by_write = 1;
        e.rec = '0;
        r_exp[q.aw.id].push_back(e);
      end
      w_beat++;
      if (w_beat > int'(q.aw.len)) begin
        w_done[w_burst] = 1;
        w_burst++;
        w_beat = 0;
      end
    end else if (sb_f || (cw_f && !Checker) || io_wr_f) begin
      fail("sbuf, compare or io write beat without a w acceptance");
    end

    // every checker beat on its way to compare has its main copy in the skew fifo
    if (Checker && !halt && !discard && chk_exp.size() > skew + skew_ahead)
      fail($sformatf("%0d checker beats taken with %0d main copies", chk_exp.size(),
                     skew + skew_ahead));

    // a checker beat reaches compare from its register, in acceptance order
    if (Checker && cw_f) begin
      if (skew > 0) skew--;
      else skew_ahead--;
      if (chk_exp.size() == 0) begin
        fail("checker compare beat without an accepted beat");
      end else begin
        chk_exp_t c;
        c = chk_exp.pop_front();
        wr_beats_checked++;
        if (cmp_wr.addr != c.e.addr || cmp_wr.data != c.e.w.data || cmp_wr.strb != c.e.w.strb ||
            cmp_wr.last != c.e.w.last || cmp_wr.attr != c.e.attr || cmp_wr.epoch != c.epoch) begin
          fail($sformatf("checker compare beat %p, expected addr %h attr %p epoch %0d", cmp_wr,
                         c.e.addr, c.e.attr, c.epoch));
        end
        if (c.last) begin
          chk_b_jobs.push_back(c.id);
          if (c.returns) chk_r_jobs.push_back('{id: c.id, beats: 1, gen: 0});
        end
      end
    end
    if (io_wr_f) io_writes++;

    // read address and dispatch
    if (ar_f) begin
      rreq_t q;
      rexp_t e;
      q = ar_list[ar_idx];
      e.beats = int'(q.ar.len) + 1;
      e.got = 0;
      e.resp = halt ? RespOkay : q.v.resp;
      e.local_rsp = halt || q.v.err != ErrNone;
      e.halted = halt;
      e.ordinal = -1;
      e.by_write = 0;
      e.rec = '{
          id: q.ar.id,
          addr: q.ar.addr,
          attr: '{
              cls: q.v.cls,
              atop: '0,
              lock: q.ar.lock,
              cache: q.ar.cache,
              prot: q.ar.prot,
              size: q.ar.size,
              burst: q.ar.burst,
              len: q.ar.len
          },
          epoch: '0
      };
      r_exp[q.ar.id].push_back(e);
      if (!halt && q.v.err != ErrNone) begin
        // marked as a read, whose record is made when it leaves its queue
        err_exp.push_back('{valid: 1, kind: q.v.err, pair: Pair, addr: q.ar.addr, corrected: 1,
                            default: '0});
      end
      ar_idx++;
    end
    if (cr_f) begin
      if (!Checker && q_cache_read(cmp_rd) && !fq_f) fail("compare read record without fwd");
      if (!Checker && !q_cache_read(cmp_rd) && !io_f) fail("device read record without io");
      if (cmp_rd.epoch != epoch) fail("read record epoch");
      if (!Checker && !front_clear && cmp_rd.attr.cls inside {ClsDevice, ClsAtomShared}) begin
        fail("device read or shared atomic dispatched away from the front of its epoch");
      end
      mark_dispatched(cmp_rd, rd_seq);
      if (Checker)
        chk_r_jobs.push_back('{id: cmp_rd.id, beats: int'(cmp_rd.attr.len) + 1, gen: 0});
      if (!Checker && !q_cache_read(cmp_rd)) io_jobs.push_back(io_req);
      rd_seq++;
    end
    if (fq_f) begin
      if (!cr_f) fail("fwd request without compare record");
      if (fwd_req.gen != gen) fail("fwd request gen");
      if (fwd_req.epoch != epoch) fail("fwd request epoch");
      fwd_jobs.push_back('{id: fwd_req.id, beats: int'(fwd_req.len) + 1, gen: fwd_req.gen});
    end
    if (Checker && (sb_f || fq_f || io_f)) fail("checker sent to sbuf, fwd or io");

    // responses from the environment
    if (fwd_rsp_fired) begin
      if (fwd_rsp.gen == gen && !halt) push_data(fwd_rsp.id, fwd_rsp.data, fwd_rsp.resp);
      fwd_beat++;
      if (fwd_beat == fwd_jobs[0].beats) begin
        void'(fwd_jobs.pop_front());
        fwd_beat = 0;
      end
    end
    if (chk_r_fired) begin
      if (!halt) push_data(chk_r.id, chk_r.data, chk_r.resp);
      chk_r_beat++;
      if (chk_r_beat == chk_r_jobs[0].beats) begin
        void'(chk_r_jobs.pop_front());
        chk_r_beat = 0;
      end
    end
    if (chk_b_fired) void'(chk_b_jobs.pop_front());
    if (io_rsp_fired) begin
      if (!io_rsp.is_b && !halt) push_data(io_rsp.id, io_rsp.data, io_rsp.resp);
      io_beat++;
      if (io_rsp.last) begin
        void'(io_jobs.pop_front());
        io_beat = 0;
      end
    end

    // core responses
    if (rsp.r_valid && req.r_ready) check_r();
    else if (repl_r_valid) fail("repl r without a core r handshake");
    if (rsp.b_valid && req.b_ready) check_b();
    else if (repl_b_valid) fail("repl b without a core b handshake");

    // error events
    if (err.valid) begin
      int found;
      found = -1;
      foreach (err_exp[i]) begin
        if (found < 0 && err_exp[i].kind == err.kind && err_exp[i].addr == err.addr) found = i;
      end
      if (found < 0) fail($sformatf("unexpected error event kind %0d addr %h", err.kind, err.addr));
      else err_exp.delete(found);
    end
  endtask

  function automatic bit b_exp_halted(int burst);
    foreach (b_exp[i]) begin
      for (int j = 0; j < b_exp[i].size(); j++) begin
        if (b_exp[i][j].burst == burst) return b_exp[i][j].halted;
      end
    end
    return 0;
  endfunction

  function automatic bit e_last(int burst, int beat);
    return beat == int'(aw_list[burst].aw.len);
  endfunction

  function automatic io_kind_e io_write_kind(wreq_t q);
    if (q.v.cls == ClsDevice) return IoDevWrite;
    if (q.aw.user == '0) return IoExclWrite;
    if (q.v.cls == ClsAtomShared) return IoAtomShared;
    return IoAtomPriv;
  endfunction

  function automatic bit q_cache_read(cmp_rd_t r);
    return r.attr.cls == ClsCache;
  endfunction

  // the oldest undispatched read of that id gets its ordinal
  task automatic mark_dispatched(cmp_rd_t rec, int ordinal);
    core_id_t id;
    id = rec.id;
    for (int i = 0; i < r_exp[id].size(); i++) begin
      if (r_exp[id][i].ordinal < 0 && !r_exp[id][i].local_rsp) begin
        r_exp[id][i].ordinal = ordinal;
        if (rec.addr != r_exp[id][i].rec.addr || rec.attr != r_exp[id][i].rec.attr) begin
          fail($sformatf("read record %p, expected %p", rec, r_exp[id][i].rec));
        end
        rd_recs_checked++;
        return;
      end
    end
    fail("read dispatched that the core never presented");
  endtask

  // data returned for the oldest dispatched read of that id still missing beats
  task automatic push_data(core_id_t id, data_t data, axi_resp_e resp);
    for (int i = 0; i < r_exp[id].size(); i++) begin
      if (!r_exp[id][i].local_rsp && r_exp[id][i].data.size() + r_exp[id][i].got <
          r_exp[id][i].beats) begin
        r_exp[id][i].data.push_back('{id: id, data: data, resp: resp, last: 0});
        return;
      end
    end
    fail($sformatf("response for id %0d with no read outstanding", id));
  endtask

  task automatic check_r();
    core_id_t id;
    id = rsp.r.id;
    if (r_exp[id].size() == 0) begin
      fail($sformatf("r beat for id %0d with nothing owed", id));
      return;
    end
    begin
      bit last;
      last = (r_exp[id][0].got == r_exp[id][0].beats - 1);
      if (rsp.r.last != last) fail($sformatf("r last %0b, expected %0b", rsp.r.last, last));
      if (r_exp[id][0].data.size() != 0) begin
        core_r_t e;
        e = r_exp[id][0].data.pop_front();
        if (rsp.r.data != e.data || rsp.r.resp != e.resp) fail("r data differs from fwd data");
        if (!Checker && !halt) begin
          if (!repl_r_valid || repl_r.r != rsp.r || int'(repl_r.seq) != r_exp[id][0].ordinal % 256 ||
              repl_r.by_write != r_exp[id][0].by_write) begin
            fail($sformatf(
                 "repl r missing or wrong (seq %0d, expected %0d)", repl_r.seq, r_exp[id][0].ordinal
                 ));
          end
        end
      end else if (halt || r_exp[id][0].halted) begin
        if (rsp.r.resp != RespOkay && !(r_exp[id][0].local_rsp && rsp.r.resp == r_exp[id][0].resp)) begin
          fail("halt answer is not okay");
        end
      end else if (r_exp[id][0].local_rsp) begin
        if (rsp.r.resp != r_exp[id][0].resp) begin
          fail($sformatf("r resp %0d, expected %0d", rsp.r.resp, r_exp[id][0].resp));
        end
        if (repl_r_valid) fail("error response replicated");
      end else begin
        fail($sformatf("r beat for id %0d before its data arrived", id));
      end
      r_exp[id][0].got++;
      if (last) void'(r_exp[id].pop_front());
    end
  endtask

  task automatic check_b();
    core_id_t id;
    bexp_t e;
    id = rsp.b.id;
    if (b_exp[id].size() == 0) begin
      fail($sformatf("b for id %0d with nothing owed", id));
      return;
    end
    e = b_exp[id].pop_front();
    if (!w_done[e.burst]) fail("b before the last w beat");
    if (e.halted || halt) begin
      if (rsp.b.resp != RespOkay && rsp.b.resp != e.resp) fail("halt b not okay");
    end else begin
      if (rsp.b.resp != e.resp) fail($sformatf("b resp %0d, expected %0d", rsp.b.resp, e.resp));
      if (!Checker && e.resp == RespOkay) begin
        if (!repl_b_valid || repl_b.b != rsp.b || int'(repl_b.seq) != aw_ordinal(
                e.burst
            ) % 256) begin
          fail($sformatf(
               "repl b missing or wrong (seq %0d, expected %0d)", repl_b.seq, aw_ordinal(e.burst)));
        end
      end else if (repl_b_valid) begin
        fail("error b replicated");
      end
    end
  endtask

  // ordinal of a write among the legal writes since the last halt
  int wr_epoch_start;

  function automatic int aw_ordinal(int burst);
    int n;
    n = 0;
    for (int i = wr_epoch_start; i < burst; i++) begin
      if (aw_list[i].v.err == ErrNone && !b_exp_halted(i)) n++;
    end
    return n;
  endfunction

  task automatic cycle();
    @(negedge clk);
    drive();
    #1;
    observe();
  endtask

  task automatic set_policy(int retire, int sb, int cmp, int fwdq, int rspp, int rr, int br, int io,
                            int awp, int arp, int wp);
    retire_pct = retire;
    issue_pct = retire;
    ahead_pct = 0;
    advance_pct = 0;
    sb_pct = sb;
    cmp_pct = cmp;
    fwd_req_pct = fwdq;
    rsp_pct = rspp;
    rready_pct = rr;
    bready_pct = br;
    io_pct = io;
    aw_pct = awp;
    ar_pct = arp;
    w_pct = wp;
  endtask

  function automatic bit owed();
    foreach (b_exp[i]) if (b_exp[i].size() != 0) return 1;
    foreach (r_exp[i]) if (r_exp[i].size() != 0) return 1;
    return 0;
  endfunction

  task automatic drain(string what, int limit);
    int n;
    n = 0;
    while (n < limit && (aw_idx < aw_list.size() || w_burst < aw_list.size() ||
                         ar_idx < ar_list.size() || owed())) begin
      cycle();
      n++;
    end
    repeat (4) cycle();
    if (n >= limit)
      fail($sformatf(
           "%s: traffic did not finish (aw %0d/%0d w %0d ar %0d/%0d)",
           what,
           aw_idx,
           aw_list.size(),
           w_burst,
           ar_idx,
           ar_list.size()
           ));
    if (err_exp.size() != 0) begin
      fail($sformatf("%s: %0d error events missing, the first kind %0d addr %h", what,
                     err_exp.size(), err_exp[0].kind, err_exp[0].addr));
      err_exp.delete();
    end
    if (!idle) fail($sformatf("%s: not idle after the traffic", what));
  endtask

  // configuration
  // requests are classified when they reach the head of their queue, so those left from the last
  // test finish under the table they were made for
  task automatic forget_read_records();
    for (int i = err_exp.size() - 1; i >= 0; i--) if (err_exp[i].corrected) err_exp.delete(i);
  endtask

  task automatic settle();
    if (aw_idx < aw_list.size() || ar_idx < ar_list.size() || w_burst < aw_list.size()) begin
      set_policy(100, 100, 100, 100, 100, 100, 100, 100, 100, 100, 100);
      drain("requests left before a table change", 2000);
    end
    // the store buffer holds no line of the old table
    sb_line = '1;
  endtask

  task automatic random_firewall(bit with_device);
    settle();
    fw = '0;
    domain = domain_t'(rnd(0, NumDomains - 1));
    for (int r = 0; r < NumRegions; r++) begin
      if (chance(60)) begin
        logic [27:0] base;
        base = 28'($urandom);
        fw[r].en = 1'b1;
        fw[r].base = base;
        fw[r].limit = base + 28'(rnd(0, 3));
        fw[r].allow = 16'($urandom);
        fw[r].allow[domain] = chance(85);
        fw[r].device = with_device && chance(30);
        fw[r].shared = chance(50);
      end
    end
  endtask

  task automatic test_random(int n, string what);
    random_firewall(0);
    for (int i = 0; i < n; i++) begin
      add_write(0, 0, 0);
      add_read(0, 0);
    end
    set_policy(80, 70, 70, 70, 70, 70, 70, 0, 60, 60, 80);
    front_pct = rnd(30, 100);
    store_close_pct = rnd(0, 60);
    repeat (300) cycle();
    set_policy(rnd(30, 100), rnd(30, 100), rnd(30, 100), rnd(30, 100), rnd(30, 100), rnd(30, 100),
               rnd(30, 100), 0, 60, 60, 80);
    ahead_pct = rnd(0, 10);
    advance_pct = rnd(0, 30);
    drain(what, 20000);
    front_pct = 100;
    store_close_pct = 0;
  endtask

  // many outstanding reads and writes answered by the halt
  task automatic test_halt();
    int n;
    int first;
    int gaps;
    int reads_sent;
    random_firewall(0);
    for (int r = 0; r < NumRegions; r++) fw[r].allow[domain] = 1'b1;
    for (int i = 0; i < 12; i++) add_read(1, 0);
    for (int i = 0; i < 6; i++) add_write(1, 0, 0);
    fwd_pause = 1;
    set_policy(100, 100, 100, 100, 100, 100, 0, 0, 100, 100, 100);
    repeat (60) cycle();
    reads_sent = ar_idx;
    gen = !gen;
    halt_nx = 1;
    retire_ok_nx = 0;
    retire_any_nx = 0;
    @(negedge clk);
    halt = 1;
    retire_ok = 0;
    retire_any = 0;
    forget_read_records();
    #1;
    observe();
    set_policy(0, 100, 100, 100, 100, 100, 100, 0, 100, 100, 100);
    first = -1;
    gaps = 0;
    n = 0;
    while (n < 200 && owed()) begin
      bit reads_owed;
      reads_owed = 0;
      foreach (r_exp[i]) if (r_exp[i].size() != 0) reads_owed = 1;
      cycle();
      n++;
      if (first < 0 && (rsp.r_valid || rsp.b_valid)) first = n;
      if (first >= 0 && reads_owed && !rsp.r_valid) gaps++;
    end
    if (first < 0 || first > 4) fail($sformatf("halt: first answer after %0d cycles", first));
    if (gaps > 1) fail($sformatf("halt: %0d cycles without an r beat while reads were owed", gaps));
    if (owed()) fail("halt: requests left unanswered");
    repeat (4) cycle();
    if (!idle) fail("halt: not idle once everything is answered");
    if (reads_sent < 8) fail($sformatf("halt: only %0d reads were outstanding", reads_sent));

    // stale fwd data of the old generation never reaches the core
    fwd_pause = 0;
    repeat (79) cycle();
    halt_nx = 0;
    cycle();
    halt = 0;
    wr_epoch_start = aw_idx;
    rd_seq = 0;
    fwd_jobs.delete();
    chk_r_jobs.delete();
    chk_b_jobs.delete();
    fwd_beat   = 0;
    chk_r_beat = 0;
    repeat (4) cycle();
  endtask

  // fence_clear while the halt still owes answers, with the core in reset. Nothing owed before the
  // clear reaches the core afterwards, and fwd data of the old generation arrives among the
  // answers to reads presented from the first cycle after the clear
  task automatic test_fence_clear(int round);
    int halt_cycles;
    int reads_sent;
    random_firewall(0);
    for (int r = 0; r < NumRegions; r++) fw[r].allow[domain] = 1'b1;
    for (int i = 0; i < 6; i++) add_read(1, 0);
    for (int i = 0; i < 4; i++) add_write(1, 0, 0);
    fwd_pause = 1;
    set_policy(100, 100, 100, 100, 0, 100, 100, 0, 100, 100, 100);
    for (int n = 0; n < 200 && (ar_idx < ar_list.size() || w_burst < aw_list.size()); n++) cycle();
    repeat (2) cycle();
    reads_sent = ar_idx;

    // halt, and answer a few beats at most before the clear
    gen = !gen;
    halt_nx = 1;
    retire_ok_nx = 0;
    retire_any_nx = 0;
    @(negedge clk);
    halt = 1;
    retire_ok = 0;
    retire_any = 0;
    forget_read_records();
    #1;
    observe();
    halt_cycles = (round == 0) ? 0 : rnd(1, 8);
    set_policy(0, 100, 100, 100, 100, rnd(0, 100), rnd(0, 100), 0, 100, 100, 100);
    repeat (halt_cycles) cycle();
    if (!owed()) fail("fence_clear: nothing was owed at the clear");

    fence_clear_nx = 1;
    @(negedge clk);
    drive();
    if (req.aw_valid || req.w_valid || req.ar_valid)
      fail($sformatf(
           "fence_clear: still presented aw %0b w %0b ar %0b (aw %0d w %0d of %0d)",
           req.aw_valid,
           req.w_valid,
           req.ar_valid,
           aw_idx,
           w_burst,
           aw_list.size()
           ));
    req.r_ready = chance(50);
    req.b_ready = chance(50);
    fence_clear = 1;
    #1;
    if (rsp.aw_ready || rsp.w_ready || rsp.ar_ready)
      fail("fence_clear: a ready is high in the clear");
    observe();
    fence_clear_nx = 0;
    halt_nx = 0;

    // the core was reset, so it forgets its requests and is owed nothing
    aw_list.delete();
    ar_list.delete();
    aw_idx  = 0;
    w_burst = 0;
    w_beat  = 0;
    ar_idx  = 0;
    foreach (b_exp[i]) b_exp[i].delete();
    foreach (r_exp[i]) r_exp[i].delete();
    beat_exp.delete();
    w_done.delete();
    chk_r_jobs.delete();
    chk_r_beat = 0;
    chk_b_jobs.delete();
    wr_epoch_start = 0;
    rd_seq = 0;

    @(negedge clk);
    fence_clear = 0;
    halt = 0;
    if (!idle) fail("fence_clear: not idle after the clear");
    if (rsp.r_valid || rsp.b_valid) fail("fence_clear: an answer survived the clear");
    for (int i = 0; i < 16; i++) begin
      add_read(1, 0);
      add_write(1, 0, 0);
    end
    fwd_pause = 0;
    set_policy(100, 100, 100, 100, 100, 100, 100, 0, 100, 100, 100);
    drive();
    #1;
    observe();
    if (ar_idx == 0 && !rsp.ar_ready) fail("fence_clear: no read accepted in the first cycle");
    set_policy(rnd(50, 100), rnd(50, 100), rnd(50, 100), rnd(50, 100), rnd(50, 100), rnd(50, 100),
               rnd(50, 100), 0, 80, 80, 80);
    drain("after fence_clear", 20000);
    if (reads_sent < 6) fail($sformatf("fence_clear: only %0d reads were outstanding", reads_sent));
    if (fwd_jobs.size() != 0 || io_jobs.size() != 0) fail("fence_clear: old data left undelivered");
  endtask

  // device accesses towards io, in one acceptance with compare
  task automatic test_io();
    int seq_before;
    random_firewall(1);
    for (int r = 0; r < NumRegions; r++) begin
      fw[r].allow[domain] = 1'b1;
      fw[r].device = 1'b1;
    end
    add_write(1, 1, 0);
    seq_before = w_burst;
    set_policy(100, 100, 100, 100, 100, 100, 100, 0, 100, 100, 100);
    repeat (20) cycle();
    if (!Checker && aw_list[$].v.err == ErrNone && w_burst != seq_before) begin
      fail("device write went on while io refused it");
    end
    set_policy(100, 100, 100, 100, 100, 100, 100, 60, 100, 100, 100);
    drain("device write", 500);
    add_read(1, 1);
    seq_before = rd_seq;
    set_policy(0, 100, 100, 100, 100, 100, 100, 100, 100, 100, 100);
    front_pct = 0;
    repeat (10) cycle();
    if (!Checker && ar_list[$].v.err == ErrNone && !close_front) begin
      fail("device read presented without close_front");
    end
    if (rd_seq != seq_before) fail("device read dispatched without retire_ok");
    set_policy(100, 100, 100, 100, 100, 100, 100, 60, 100, 100, 100);
    front_pct = 100;
    drain("device read", 500);
    if (close_front) fail("close_front stays after the device read left");
  endtask

  // one region over the whole address space
  task automatic single_region(bit device, bit shared);
    settle();
    fw = '0;
    domain = domain_t'(rnd(0, NumDomains - 1));
    fw[0].en = 1'b1;
    fw[0].base = '0;
    fw[0].limit = '1;
    fw[0].allow = '1;
    fw[0].device = device;
    fw[0].shared = shared;
  endtask

  // an access that closes in front is held, with close_front, until the front of an epoch;
  // the rest goes on with retire_ok alone
  task automatic front_case(string what, bit is_read, bit held);
    int rd_before;
    int wr_before;
    rd_before = rd_seq;
    wr_before = w_burst;
    set_policy(100, 100, 100, 100, 100, 100, 100, 100, 100, 100, 100);
    front_pct = 0;
    front_clear = Checker;
    front_clear_nx = Checker;
    repeat (12) cycle();
    if (!Checker && held) begin
      if (!close_front) fail($sformatf("%s: held without close_front", what));
      if (rd_seq != rd_before || w_burst != wr_before) begin
        fail($sformatf("%s: taken away from the front of its epoch", what));
      end
    end else begin
      if (close_front) fail($sformatf("%s: close_front for an access that needs none", what));
      if (is_read && rd_seq == rd_before) fail($sformatf("%s: read not dispatched", what));
      if (!is_read && w_burst == wr_before) fail($sformatf("%s: write not accepted", what));
    end
    front_pct = 100;
    repeat (2) cycle();
    if (close_front && dut.held2_q)
      fail($sformatf("%s: close_front stays at the front", what));
    // a held write of up to four beats is taken one beat a cycle
    for (int i = 0; i < 4 && !is_read && w_burst == wr_before; i++) cycle();
    if (is_read && rd_seq == rd_before)
      fail($sformatf("%s: read not dispatched at the front", what));
    if (!is_read && w_burst == wr_before) fail($sformatf("%s: write not taken at the front", what));
    drain(what, 500);
  endtask

  task automatic test_front();
    store_close_pct = -1;
    single_region(1, 0);
    add_read(1, 1);
    front_case("device read", 1, 1);

    single_region(0, 1);
    add_write(1, 0, 1, 6'h10);
    front_case("shared atomic", 0, 1);

    single_region(0, 0);
    add_write(1, 0, 1, 6'h10);
    front_case("private atomic", 0, 0);

    single_region(1, 1);
    add_write(1, 1, 1, 6'h10);
    front_case("shared atomic in a device region", 0, 1);

    single_region(0, 0);
    add_write(1, 0, 0);
    store_close = 0;
    front_case("store", 0, 0);

    single_region(0, 0);
    add_write(1, 0, 0);
    add_write(1, 0, 0);
    store_close = !Checker;
    front_case("store after a device write", 0, 1);
    store_close = 0;
    store_close_pct = 0;
  endtask

  // a read presented or queued behind a device read held at the front keeps the interrupt
  // delivery off the next count, so it must be flagged while the device read waits
  task automatic test_read_behind();
    bit seen;
    single_region(1, 0);
    add_read(1, 1);
    add_read(1, 1);
    set_policy(100, 100, 100, 100, 100, 100, 100, 100, 100, 100, 100);
    front_pct = 0;
    front_clear = Checker;
    front_clear_nx = Checker;
    seen = 0;
    repeat (12) begin
      cycle();
      if (read_behind) seen = 1;
    end
    if (!Checker && !seen) fail("read behind a held device read not flagged");
    front_pct = 100;
    drain("reads behind a device read", 500);
  endtask

  // writes to one line presented as a core presents them, the next aw with its first beat once
  // the previous write is accepted: cacheable beats are taken one a cycle (the first write may
  // wait a cycle for the lookup of its page), device beats one cycle after their aw
  task automatic stream_case(string what, bit device);
    int n;
    int first;
    int last;
    int beats;
    int bypassed;
    addr_t line;
    single_region(device, 0);
    line = {$urandom, $urandom};
    for (int i = 0; i < 40; i++) begin
      add_write(1, 0, 0);
      aw_list[$].aw.addr[AddrW-1:LineOffW] = line[AddrW-1:LineOffW];
    end
    in_order = 1;
    set_policy(100, 100, 100, 100, 100, 100, 100, 100, 100, 0, 100);
    first = -1;
    last = -1;
    beats = 0;
    bypassed = 0;
    n = 0;
    while (n < 2000 && w_burst < aw_list.size()) begin
      int aw_before;
      int w_before;
      aw_before = aw_idx;
      w_before  = w_burst;
      cycle();
      if (w_fired) begin
        if (first < 0) first = n;
        last = n;
        beats++;
        if (aw_fired && w_before == aw_before) bypassed++;
      end
      n++;
    end
    in_order = 0;
    if (!device || Checker) begin
      if (last - first + 1 != beats || bypassed < 39) begin
        fail($sformatf(
             "%s: %0d beats took %0d cycles, %0d first beats with their aw",
             what,
             beats,
             last - first + 1,
             bypassed
             ));
      end
    end else if (bypassed != 0) begin
      fail($sformatf("%s: %0d device beats went out in the cycle of their aw", what, bypassed));
    end
    drain(what, 1000);
  endtask

  task automatic test_stream();
    stream_case("cacheable stream", 0);
    stream_case("device stream", 1);
  endtask

  // an atomic or store-conditional to the line of the store buffer port, its aw presented with
  // its w beat: the compare never takes the operand, which waits for the i/o unit (SR-6)
  task automatic test_gather_atomic();
    addr_t a;
    int taken;
    single_region(0, 0);
    a = {$urandom, $urandom};
    a[3:0] = '0;
    for (int kind = 0; kind < 2; kind++) begin
      add_write(1, 0, kind == 0, 6'h20);
      aw_list[$].aw.addr = a;
      aw_list[$].aw.len = '0;
      aw_list[$].aw.burst = BurstIncr;
      aw_list[$].aw.lock = (kind == 1);
      aw_list[$].w = '{aw_list[$].w[0]};
      aw_list[$].w[0].last = 1'b1;
      aw_list[$].v = classify(a, '0, aw_list[$].aw.size, BurstIncr, 1);
    end
    in_order = 1;
    sb_line = a[AddrW-1:LineOffW];
    sb_epoch = epoch;
    set_policy(100, 100, 100, 100, 100, 100, 100, 0, 100, 100, 100);
    taken = w_burst;
    repeat (20) begin
      cycle();
      if (sb_wr_valid) fail("gather atomic: the operand reached the store buffer");
    end
    if (!Checker && w_burst != taken) fail("gather atomic: taken by the compare while the i/o unit waits");
    io_pct = 100;
    drain("gather atomic", 500);
    in_order = 0;
  endtask

  // a checker storing to a new line every cycle, with the main core's copies in the skew fifo,
  // keeps one store a cycle (SR-9), also with its count near the limit once its limit is issued
  task automatic test_checker_rate();
    for (int by_copy = 0; by_copy < 2; by_copy++) begin
      int start;
      int first;
      single_region(0, 0);
      first = w_burst;
      for (int i = 0; i < 40; i++) begin
        add_single_write();
      end
      in_order = 1;
      skew = SkewDepth;
      skew_ahead = 0;
      set_policy(by_copy ? 0 : 100, 100, 100, 100, 100, 100, 100, 100, 100, 100, 100);
      issue_pct = 100;
      start = 0;
      while (w_burst < aw_list.size() && start < 200) begin
        cycle();
        start++;
      end
      if (Checker && start > 40 + 4)
        fail($sformatf("checker rate: 40 stores took %0d cycles, retire permission %0d%%", start,
                       retire_pct));
      if (!Checker && by_copy && w_burst != first)
        fail("main core: a write accepted without retire permission");
      set_policy(100, 100, 100, 100, 100, 100, 100, 100, 100, 100, 100);
      drain("checker rate", 500);
      in_order = 0;
    end
  endtask

  // a checker store with no main copy waits at the port, its w beat presented with its aw or its
  // aw queued alone, and the compare is told so from the cycle after; a main-core store waits
  // only while its beat is presented
  task automatic test_checker_wait();
    for (int alone = 0; alone < 2; alone++) begin
      int hold;
      int accepted;
      int seen;
      int expected;
      int first;
      string what;
      what = alone ? "write wait, aw alone" : "write wait, aw and w";
      single_region(0, 0);
      add_single_write();
      first = w_burst;
      in_order = 1;
      skew = 0;
      skew_ahead = 0;
      set_policy(100, 100, 0, 100, 100, 100, 100, 100, 100, 100, alone ? 0 : 100);
      hold = 40;
      accepted = -1;
      seen = 0;
      for (int n = 0; n < hold; n++) begin
        cycle();
        if (aw_fired && accepted < 0) accepted = n;
        if (cmp_wr_wait) seen++;
      end
      if (Checker && w_burst != first)
        fail($sformatf("%s: the store was taken with no main copy", what));
      // the w beat waits from the first cycle, an aw alone from the cycle after its acceptance
      if (!Checker && w_burst != first) fail($sformatf("%s: the held store was taken", what));
      if (!alone) expected = hold - 1;
      else if (!Checker) expected = 0;
      else expected = (accepted < 0) ? 0 : hold - accepted - 2;
      if (Checker && alone && accepted < 0) fail($sformatf("%s: the aw was never accepted", what));
      if (seen != expected)
        fail($sformatf("%s: wait shown in %0d of %0d cycles, expected %0d (aw taken in cycle %0d)",
                       what, seen, hold, expected, accepted));

      // the main copy comes, the beat is taken and the wait ends a cycle later
      skew = SkewDepth;
      set_policy(100, 100, 100, 100, 100, 100, 100, 100, 100, 100, 100);
      for (int n = 0; n < 50 && w_burst < aw_list.size(); n++) cycle();
      if (w_burst < aw_list.size()) fail($sformatf("%s: the store was not taken", what));
      cycle();
      if (cmp_wr_wait) fail($sformatf("%s: wait still shown after the beat was taken", what));
      set_policy(100, 100, 100, 100, 100, 100, 100, 100, 100, 100, 100);
      drain(what, 500);
      in_order = 0;
    end
  endtask

  // A checker whose main core has gone on to the next epoch takes its beats on the retire
  // permission, which counts every main copy, so they meet the next epoch's copies in compare.
  // The issued limit counts the copies of the checker's epoch only and takes none of them.
  task automatic test_checker_ahead();
    for (int by_copy = 0; by_copy < 2; by_copy++) begin
      int first;
      single_region(0, 0);
      for (int i = 0; i < 8; i++) begin
        add_single_write();
      end
      in_order = 1;
      skew = 0;
      skew_ahead = SkewDepth;
      set_policy(by_copy ? 0 : 100, 100, 100, 100, 100, 100, 100, 100, 100, 100, 100);
      issue_pct = 100;
      ahead_pct = 100;
      // a permission given before the policy changed may still take a store
      if (by_copy) begin
        retire_ok_nx = 0;
        retire_any_nx = 0;
      end
      repeat (2) cycle();
      first = w_burst;
      repeat (40) cycle();
      if (!by_copy && w_burst == first) fail("ahead: no store taken on the retire permission");
      if (by_copy && w_burst != first)
        fail($sformatf("ahead: %0d stores taken on the issued limit with no copy of its epoch",
                       w_burst - first));
      set_policy(100, 100, 100, 100, 100, 100, 100, 100, 100, 100, 100);
      drain("checker ahead", 500);
      in_order = 0;
    end
  endtask

  // a checker beat taken in the cycle of a discard, or in the cycle before, never reaches
  // compare, and it is answered like a beat taken during a halt (SR-10)
  task automatic test_discard();
    for (int when = 0; when < 3; when++) begin
      int target;
      single_region(0, 0);
      add_single_write();
      target = aw_list.size() - 1;
      skew = SkewDepth;
      skew_ahead = 0;
      set_policy(100, 100, 100, 100, 100, 100, 100, 100, 100, 100, 100);
      while (w_burst <= target) begin
        @(negedge clk);
        drive();
        #1;
        // discard in the cycle of the acceptance, a cycle later, or two cycles later
        if (req.w_valid && rsp.w_ready && w_burst == target && when == 0) discard = Checker;
        observe();
      end
      if (when == 1) begin
        @(negedge clk);
        drive();
        discard = Checker;
        #1;
        observe();
      end
      if (when != 2 && Checker) begin
        // the beat is answered locally and reaches compare no more
        foreach (b_exp[i]) foreach (b_exp[i][j]) if (b_exp[i][j].burst == target) begin
          b_exp[i][j].halted = 1;
          b_exp[i][j].resp = RespOkay;
        end
        void'(chk_exp.pop_back());
      end
      @(negedge clk);
      drive();
      discard = 0;
      #1;
      observe();
      drain("discard", 500);
    end
  endtask

  // atomics that return a value get an r beat and a b, the r carrying the write's ordinal
  task automatic test_atomic_return();
    logic [AtopW-1:0] atop[5] = '{6'h20, 6'h30, 6'h00, 6'h10, 6'h31};
    single_region(0, 0);
    // an atomic never shares its id with another outstanding request
    foreach (atop[i]) begin
      add_write(1, 0, atop[i] != '0, atop[i]);
      if (atop[i] != '0) aw_list[$].aw.id = core_id_t'(8 + i);
    end
    add_read(1, 0);
    set_policy(100, 100, 100, 100, 80, 100, 100, 100, 100, 100, 100);
    drain("atomics that return a value", 1000);
  endtask

  // a two-beat write with lock set ahead of a one-beat exclusive write at the same address, each
  // aw presented with its first beat: the burst is refused with SLVERR, none of its beats
  // leaves, and the exclusive write behind it goes to io alone
  task automatic test_exclusive_burst();
    int io_before;
    int exclusive;
    addr_t a;
    for (int shared = 0; shared < 2; shared++) begin
      single_region(0, shared != 0);
      exclusive = 0;
      for (int i = 0; i < 8; i++) begin
        // most pairs stay in the page of the last aw, so both writes can take the page's result
        if (i == 0 || chance(30)) a = {$urandom, $urandom};
        a[11:0] = {6'($urandom), 2'(rnd(0, 2)), 4'h0};
        for (int beats = 2; beats > 0; beats--) begin
          wreq_t q;
          q.aw = '0;
          q.aw.id = core_id_t'(i % 2);
          q.aw.addr = a;
          q.aw.len = 8'(beats - 1);
          q.aw.size = 3'd4;
          q.aw.burst = BurstIncr;
          q.aw.lock = 1'b1;
          q.aw.cache = 4'b0011;
          for (int b = 0; b < beats; b++) begin
            axi_w_t w;
            w.data = {$urandom, $urandom, $urandom, $urandom};
            w.strb = '1;
            w.last = (b == beats - 1);
            q.w.push_back(w);
          end
          q.v = classify(q.aw.addr, q.aw.len, q.aw.size, q.aw.burst, 1);
          q.ordinal = -1;
          if ((beats == 1) != (q.v.err == ErrNone))
            fail($sformatf("exclusive bursts: verdict %s for %0d beats", q.v.err.name(), beats));
          if (beats == 1) exclusive++;
          aw_list.push_back(q);
        end
      end
      in_order  = 1;
      io_before = io_writes;
      set_policy(100, 100, 100, 100, 80, 100, 100, 70, 100, 100, 100);
      front_pct = 60;
      drain("exclusive bursts", 2000);
      in_order  = 0;
      front_pct = 100;
      if (io_writes - io_before != (Checker ? 0 : exclusive))
        fail($sformatf(
             "exclusive bursts: %0d io write requests for %0d exclusive writes",
             io_writes - io_before,
             exclusive
             ));
    end
  endtask

  // cacheable reads go on while retire_ok is low, writes wait
  // every single bit of cache and prot flipped from the core model's values
  task automatic test_attr_bits();
    int wr_before;
    int rd_before;
    fw = '0;
    fw[0].en = 1'b1;
    fw[0].limit = '1;
    fw[0].allow = '1;
    for (int b = 0; b < 7; b++) begin
      logic [6:0] bits;
      bits = {4'b0011, 3'b000} ^ (7'd1 << b);
      add_write(1, 0, 0);
      aw_list[$].aw.cache = bits[6:3];
      aw_list[$].aw.prot  = bits[2:0];
      add_read(1, 0);
      ar_list[$].ar.cache = bits[6:3];
      ar_list[$].ar.prot  = bits[2:0];
    end
    wr_before = wr_beats_checked;
    rd_before = rd_recs_checked;
    set_policy(100, 100, 100, 100, 100, 100, 100, 0, 100, 100, 100);
    drain("cache and prot bits", 2000);
    if (wr_beats_checked - wr_before < 7 || rd_recs_checked - rd_before != 7) begin
      fail($sformatf(
           "cache and prot bits: %0d write beats and %0d read records checked",
           wr_beats_checked - wr_before,
           rd_recs_checked - rd_before
           ));
    end
  endtask

  task automatic test_loads_ungated();
    int reads_before;
    int writes_before;
    int legal;
    random_firewall(0);
    for (int r = 0; r < NumRegions; r++) fw[r].allow[domain] = 1'b1;
    legal = 0;
    for (int i = 0; i < 6; i++) begin
      add_read(1, 0);
      if (ar_list[$].v.err == ErrNone) legal++;
      add_write(1, 0, 0);
    end
    reads_before  = rd_seq;
    writes_before = w_burst;
    set_policy(0, 100, 100, 100, 100, 100, 100, 0, 100, 100, 100);
    repeat (60) cycle();
    if (rd_seq - reads_before != legal) begin
      fail($sformatf("%0d of %0d loads went on without retire_ok", rd_seq - reads_before, legal));
    end
    if (w_burst != writes_before) fail("a store went on without retire_ok");
    set_policy(100, 100, 100, 100, 100, 100, 100, 0, 100, 100, 100);
    drain("loads without retire_ok", 1000);
  endtask

  task automatic test_reset();
    random_firewall(0);
    for (int i = 0; i < 20; i++) begin
      add_write(0, 0, 0);
      add_read(0, 0);
    end
    set_policy(80, 70, 70, 70, 70, 70, 70, 0, 60, 60, 80);
    repeat (rnd(20, 80)) cycle();
    @(negedge clk);
    rst_n = 0;
    early_rst_n = 0;
    #1;
    observe();
    repeat (3) cycle();
    clear_model();
    w_done.delete();
    wr_epoch_start = 0;
    gen = 0;
    req = '0;
    fwd_rsp_valid = 0;
    chk_r_valid = 0;
    chk_b_valid = 0;
    io_rsp_valid = 0;
    add_read(1, 0);
    early_rst_n = 1;
    @(negedge clk);
    // the ready registers left reset at the last edge and took the permission given for this cycle
    retire_ok = retire_ok_nx;
    retire_any = retire_any_nx;
    req.ar_valid = 1;
    req.ar = ar_list[0].ar;
    rst_n = 1;
    #1;
    if (!rsp.ar_ready) fail("the first cycle after reset does not accept");
    observe();
    drain("after reset", 2000);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 2 + 32'(Checker)));
    errors = 0;
    done = 0;
    gen = 0;
    rst_n = 0;
    early_rst_n = 0;
    halt = 0;
    halt_nx = 0;
    retire_ok_nx = 0;
    retire_any_nx = 0;
    issued_nx = 0;
    fence_clear = 0;
    fence_clear_nx = 0;
    front_clear = 1;
    front_clear_nx = 1;
    sb_line = '0;
    sb_ready_nx = 0;
    cmp_ok_nx = 0;
    io_ok_nx = 0;
    discard = 0;
    skew = 0;
    skew_ahead = 0;
    sb_epoch = '0;
    held_model = 0;
    held_model2 = 0;
    margin_exp = 0;
    store_close = 0;
    in_order = 0;
    wait_model = 0;
    front_pct = 100;
    store_close_pct = 0;
    epoch = '0;
    fwd_pause = 0;
    req = '0;
    fwd_rsp = '0;
    fwd_rsp_valid = 0;
    chk_r = '0;
    chk_r_valid = 0;
    chk_b = '0;
    chk_b_valid = 0;
    io_rsp = '0;
    io_rsp_valid = 0;
    wr_epoch_start = 0;
    wr_beats_checked = 0;
    io_writes = 0;
    rd_recs_checked = 0;
    clear_model();
    w_done.delete();
    fw = '0;
    domain = '0;
    set_policy(0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    repeat (2) @(negedge clk);
    early_rst_n = 1;
    @(negedge clk);
    rst_n = 1;

    test_random(60, "random");
    epoch = epoch + 1;
    test_halt();
    test_random(40, "random after halt");
    test_fence_clear(0);
    test_fence_clear(1);
    test_random(40, "random after fence_clear");
    test_io();
    test_front();
    test_read_behind();
    test_stream();
    test_atomic_return();
    test_gather_atomic();
    test_checker_rate();
    test_checker_ahead();
    test_checker_wait();
    test_discard();
    test_exclusive_burst();
    test_attr_bits();
    test_loads_ungated();
    test_reset();
    epoch = epoch + 3;
    test_random(80, "random long");

    // no permission once this side is done, while the clock runs on for the other side
    retire_ok_nx = 0;
    retire_any_nx = 0;
    issued_nx = 0;
    set_policy(0, 0, 0, 0, 0, 100, 100, 0, 0, 0, 0);
    repeat (2) cycle();
    done = 1;
  end

endmodule
