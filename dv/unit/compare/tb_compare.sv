module tb_compare;
  import eb_pkg::*;

  localparam int Watchdog = 400000;
  localparam logic [63:0] CrcPoly = 64'h42F0_E1EB_A9EA_3693;

  logic                       clk;
  logic                       rst_n;
  logic                       main_wr_valid;
  cmp_wr_t                    main_wr;
  logic                       main_wr_ready;
  logic                       main_rd_valid;
  cmp_rd_t                    main_rd;
  logic                       main_rd_ready;
  logic                       main_blocked;
  logic                       repl_r_valid;
  repl_r_t                    repl_r;
  logic                       repl_b_valid;
  repl_b_t                    repl_b;
  logic                       chk_wr_valid;
  cmp_wr_t                    chk_wr;
  logic                       chk_wr_ready;
  logic                       chk_wr_wait;
  logic        [SkewCntW-1:0] skew_count;
  logic        [SkewCntW-1:0] skew_total;
  logic                       chk_rd_valid;
  cmp_rd_t                    chk_rd;
  logic                       chk_rd_ready;
  logic                       chk_r_valid;
  core_r_t                    chk_r;
  logic                       chk_r_ready;
  logic                       chk_b_valid;
  core_b_t                    chk_b;
  logic                       chk_b_ready;
  ctrl_in_t                   ctrl_main;
  ctrl_in_t                   ctrl_chk;
  logic                       ckpt_ready_main;
  logic                       ckpt_ready_chk;
  epoch_t                     epoch_main;
  epoch_t                     epoch_chk;
  logic        [TimeoutW-1:0] stall_timeout;
  logic                       halt;
  logic                       discard;
  inj_cfg_t                   inj;
  logic                       inj_done;
  cmp_status_t                status;
  err_evt_t                   mismatch;
  err_evt_t                   ecc;

  // the port registers of the block sit in front of the compare unit
  ctrl_in_t ctrl_main_reg;
  ctrl_in_t ctrl_chk_reg;
  // verilator lint_off UNUSEDSIGNAL
  logic     held_main;
  logic     held_chk;
  // verilator lint_on UNUSEDSIGNAL

  eb_ctrl_in u_ctrl_main (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .ctrl_i      (ctrl_main),
      .ckpt_ready_i(ckpt_ready_main),
      .discard_i   (discard),
      .ctrl_o      (ctrl_main_reg),
      .ckpt_held_o (held_main)
  );

  eb_ctrl_in u_ctrl_chk (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .ctrl_i      (ctrl_chk),
      .ckpt_ready_i(ckpt_ready_chk),
      .discard_i   (discard),
      .ctrl_o      (ctrl_chk_reg),
      .ckpt_held_o (held_chk)
  );

  eb_compare #(
      .Pair('0)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .main_wr_valid_i  (main_wr_valid),
      .main_wr_i        (main_wr),
      .main_wr_ready_o  (main_wr_ready),
      .main_rd_valid_i  (main_rd_valid),
      .main_rd_i        (main_rd),
      .main_rd_ready_o  (main_rd_ready),
      .main_blocked_i   (main_blocked),
      .repl_r_valid_i   (repl_r_valid),
      .repl_r_i         (repl_r),
      .repl_b_valid_i   (repl_b_valid),
      .repl_b_i         (repl_b),
      .chk_wr_valid_i   (chk_wr_valid),
      .chk_wr_wait_i    (chk_wr_wait),
      .chk_wr_i         (chk_wr),
      .chk_wr_ready_o   (chk_wr_ready),
      .skew_count_o     (skew_count),
      .skew_total_o     (skew_total),
      .chk_rd_valid_i   (chk_rd_valid),
      .chk_rd_i         (chk_rd),
      .chk_rd_ready_o   (chk_rd_ready),
      .chk_r_valid_o    (chk_r_valid),
      .chk_r_o          (chk_r),
      .chk_r_ready_i    (chk_r_ready),
      .chk_b_valid_o    (chk_b_valid),
      .chk_b_o          (chk_b),
      .chk_b_ready_i    (chk_b_ready),
      .ctrl_main_i      (ctrl_main_reg),
      .ctrl_chk_i       (ctrl_chk_reg),
      .ckpt_ready_main_i(ckpt_ready_main),
      .ckpt_ready_chk_i (ckpt_ready_chk),
      .epoch_main_i     (epoch_main),
      .epoch_chk_i      (epoch_chk),
      .stall_timeout_i  (stall_timeout),
      .halt_i           (halt),
      .discard_i        (discard),
      .inj_i            (inj),
      .inj_done_o       (inj_done),
      .status_o         (status),
      .mismatch_o       (mismatch),
      .ecc_o            (ecc)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned seed;
  int errors;
  longint cycles;
  longint skew_counts_checked;
  longint skew_counts_apart;

  // reference crc-64/ecma-182, bytewise, most significant byte of a word first
  function automatic logic [63:0] crc_byte(logic [63:0] crc, logic [7:0] b);
    crc = crc ^ {b, 56'h0};
    for (int i = 0; i < 8; i++) begin
      crc = crc[63] ? ((crc << 1) ^ CrcPoly) : (crc << 1);
    end
    return crc;
  endfunction

  function automatic logic [63:0] crc_words(logic [63:0] words[$]);
    logic [63:0] crc;
    crc = '0;
    foreach (words[w]) begin
      for (int b = 7; b >= 0; b--) begin
        crc = crc_byte(crc, words[w][8*b+:8]);
      end
    end
    return crc;
  endfunction

  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  // model state
  // stimulus lists and progress
  cmp_wr_t main_wl [$];
  cmp_wr_t chk_wl  [$];
  cmp_rd_t main_rl [$];
  cmp_rd_t chk_rl  [$];
  int      main_wi;
  int      chk_wi;
  int      main_ri;
  int      chk_ri;

  // main responses still to be given, and the order they were given
  typedef struct {
    core_r_t r;
    seq_t    seq;
    bit      by_write;
    int      read;
  } rbeat_t;

  typedef struct {
    core_b_t b;
    seq_t    seq;
  } bresp_t;

  rbeat_t           r_todo         [$];
  repl_r_t          r_given        [$];
  bresp_t           b_todo         [$];
  repl_b_t          b_given        [$];

  int               main_wr_bursts;
  int               chk_wr_bursts;
  int               chk_reads;
  int               resv;
  int               chk_r_seen;
  int               chk_b_seen;
  int               max_lag;

  // drive policy
  int               main_w_pct;
  int               chk_w_pct;
  int               main_r_pct;
  int               chk_r_pct;
  int               repl_pct;
  int               rready_pct;
  int               bready_pct;
  int               lag_cap;
  // the capture unit's report of a checker write waiting at its port
  int               chk_wait_pct;

  // expected mismatch
  bit               mm_expect;
  err_kind_e        mm_kind;
  addr_t            mm_addr;
  bit               mm_seen;
  err_kind_e        mm_seen_kind;
  addr_t            mm_seen_addr;
  int               ecc_seen;
  int               inj_seen;

  // stall count of the specification, with its own timeout expectation
  bit               model_on;
  int               model_count;
  bit               model_due;
  bit               model_done;
  int               model_timeouts;
  int               model_excused;
  int               model_held;
  bit               ck_main_open;
  bit               ck_chk_open;

  // markers to pulse in the next cycle
  bit               mark_main;
  bit               mark_chk;

  // checkpoint streams
  logic      [63:0] ck_main_words  [$];
  logic      [63:0] ck_chk_words   [$];
  int               ck_main_idx;
  int               ck_chk_idx;

  task automatic clear_model();
    main_wl.delete();
    chk_wl.delete();
    main_rl.delete();
    chk_rl.delete();
    r_todo.delete();
    r_given.delete();
    b_todo.delete();
    b_given.delete();
    ck_main_words.delete();
    ck_chk_words.delete();
    main_wi = 0;
    chk_wi = 0;
    main_ri = 0;
    chk_ri = 0;
    ck_main_idx = 0;
    ck_chk_idx = 0;
    main_wr_bursts = 0;
    chk_wr_bursts = 0;
    chk_reads = 0;
    resv = 0;
    chk_r_seen = 0;
    chk_b_seen = 0;
    mm_expect = 0;
    mm_seen = 0;
    model_count = 0;
    model_due = 0;
    model_done = 0;
    ck_main_open = 0;
    ck_chk_open = 0;
    mark_main = 0;
    mark_chk = 0;
    chk_wait_pct = 0;
  endtask

  // stimulus generation
  function automatic req_attr_t make_attr(int len, bit wr);
    req_attr_t a;
    a.cls   = ClsCache;
    a.atop  = '0;
    a.lock  = 1'b0;
    a.cache = 4'(rnd(0, 15));
    a.prot  = 3'(rnd(0, 7));
    a.size  = 3'd4;
    a.burst = BurstIncr;
    a.len   = 8'(len);
    if (!wr && chance(10)) begin
      a.cls  = ClsDevice;
      a.size = 3'(rnd(0, 4));
    end
    return a;
  endfunction

  task automatic add_write(int beats, epoch_t ep);
    addr_t base;
    req_attr_t a;
    base = {$urandom, $urandom} & {{(AddrW - 6) {1'b1}}, 6'h0};
    a = make_attr(beats - 1, 1);
    if (beats == 1 && chance(15)) begin
      a.cls  = ClsAtomPriv;
      a.atop = AtopW'(6'h20 + rnd(0, 31));
    end
    for (int i = 0; i < beats; i++) begin
      cmp_wr_t w;
      w.addr  = base + addr_t'(16 * i);
      w.data  = {$urandom, $urandom, $urandom, $urandom};
      w.strb  = strb_t'($urandom);
      w.attr  = a;
      w.epoch = ep;
      w.last  = (i == beats - 1);
      main_wl.push_back(w);
      chk_wl.push_back(w);
    end
  endtask

  task automatic add_read(int len, epoch_t ep);
    cmp_rd_t r;
    r.id    = core_id_t'(rnd(0, 3));
    r.addr  = {$urandom, $urandom} & {{(AddrW - 4) {1'b1}}, 4'h0};
    r.attr  = make_attr(len, 0);
    r.epoch = ep;
    main_rl.push_back(r);
    r.epoch = ep + epoch_t'(chance(30));
    chk_rl.push_back(r);
  endtask

  // main requests held by the block
  bit hold_wr;
  bit hold_rd;

  // per-cycle drive
  bit main_w_on;
  bit chk_w_on;
  bit main_r_on;
  bit chk_r_on;
  int r_pick;
  int b_pick;

  // the oldest pending beat of each id may go, so reads of different ids overtake
  function automatic int pick_r();
    int cand[$];
    bit seen_id[16];
    foreach (seen_id[i]) seen_id[i] = 0;
    foreach (r_todo[i]) begin
      if (!seen_id[r_todo[i].r.id]) begin
        cand.push_back(i);
        seen_id[r_todo[i].r.id] = 1;
      end
    end
    if (cand.size() == 0) return -1;
    return cand[$urandom%cand.size()];
  endfunction

  function automatic int pick_b();
    int cand[$];
    bit seen_id[16];
    foreach (seen_id[i]) seen_id[i] = 0;
    foreach (b_todo[i]) begin
      if (!seen_id[b_todo[i].b.id]) begin
        cand.push_back(i);
        seen_id[b_todo[i].b.id] = 1;
      end
    end
    if (cand.size() == 0) return -1;
    return cand[$urandom%cand.size()];
  endfunction

  bit main_wr_fired;
  bit chk_wr_fired;
  bit main_rd_fired;
  bit chk_rd_fired;

  task automatic drive();
    // hold a presented request until it is taken
    if (!main_wr_valid || main_wr_fired) begin
      main_wr_valid = (main_wi < main_wl.size()) && chance(main_w_pct);
      if (main_wr_valid) main_wr = main_wl[main_wi];
    end
    if (!chk_wr_valid || chk_wr_fired) begin
      chk_wr_valid = (chk_wi < chk_wl.size()) && chance(chk_w_pct) &&
          (main_wi - chk_wi <= lag_cap || lag_cap < 0);
      if (chk_wr_valid) chk_wr = chk_wl[chk_wi];
    end
    if (!main_rd_valid || main_rd_fired) begin
      main_rd_valid = (main_ri < main_rl.size()) && chance(main_r_pct);
      if (main_rd_valid) main_rd = main_rl[main_ri];
    end
    if (hold_wr) main_wr_valid = 0;
    if (hold_rd) main_rd_valid = 0;
    main_blocked = (hold_wr && main_wi < main_wl.size()) || (hold_rd && main_ri < main_rl.size());
    if (!chk_rd_valid || chk_rd_fired) begin
      chk_rd_valid = (chk_ri < chk_rl.size()) && chance(chk_r_pct);
      if (chk_rd_valid) chk_rd = chk_rl[chk_ri];
    end
    chk_wr_wait = (chk_wait_pct != 0) && chance(chk_wait_pct);
    r_pick = chance(repl_pct) ? pick_r() : -1;
    repl_r_valid = (r_pick >= 0);
    if (repl_r_valid)
      repl_r = '{
          r: r_todo[r_pick].r,
          seq: r_todo[r_pick].seq,
          by_write: r_todo[r_pick].by_write
      };
    b_pick = chance(repl_pct) ? pick_b() : -1;
    repl_b_valid = (b_pick >= 0);
    if (repl_b_valid) repl_b = '{b: b_todo[b_pick].b, seq: b_todo[b_pick].seq};
    chk_r_ready = chance(rready_pct);
    chk_b_ready = chance(bready_pct);
    ctrl_main.marker = mark_main;
    ctrl_chk.marker = mark_chk;
    mark_main = 0;
    mark_chk = 0;
    ctrl_main.ckpt_valid = (ck_main_idx < ck_main_words.size()) && chance(70);
    ctrl_main.ckpt_data = ctrl_main.ckpt_valid ? ck_main_words[ck_main_idx] : '0;
    ctrl_chk.ckpt_valid = (ck_chk_idx < ck_chk_words.size()) && chance(70);
    ctrl_chk.ckpt_data = ctrl_chk.ckpt_valid ? ck_chk_words[ck_chk_idx] : '0;
    ckpt_ready_main = chance(80);
    ckpt_ready_chk = chance(80);
  endtask

  // per-cycle check
  function automatic err_kind_e wr_kind(cmp_wr_t m, cmp_wr_t c);
    if (m.addr != c.addr) return ErrMmAddr;
    if (m.data != c.data) return ErrMmData;
    if (m.strb != c.strb) return ErrMmStrb;
    if (m.attr != c.attr || m.last != c.last) return ErrMmAttr;
    if (m.epoch != c.epoch) return ErrMmEpoch;
    return ErrNone;
  endfunction

  // a cycle stalls when something of one core waits for the other core and the pair is not
  // halted. A blocked main core excuses the cycle only if nothing of the main core waits for the
  // checker and neither core is ahead in the checkpoint stream. A main entry waits from the cycle
  // after it was taken, a core is ahead in the checkpoint stream from the cycle after its marker,
  // and a timeout is reported in the cycle after the last stall cycle. The model pairs no
  // checkpoint results, so at most one core sends a marker while it runs.
  task automatic stall_model();
    bit main_waits;
    bit chk_waits;
    bit progress;
    bit report;
    report = mismatch.valid && (mismatch.kind == ErrTimeout);
    if (report != model_due) begin
      $error("stall model: timeout report %0b, expected %0b (count %0d of %0d)", report, model_due,
             model_count, stall_timeout);
      errors++;
    end
    if (model_due) model_timeouts++;
    model_due = 0;
    if (model_done) return;
    if (ck_main_open && ck_chk_open) begin
      $error("stall model: both cores sent a marker");
      errors++;
    end
    main_waits = (main_wi > chk_wi) || (main_ri > chk_ri) || (r_given.size() != 0) ||
        (b_given.size() != 0) || ck_main_open;
    chk_waits = chk_wr_valid || chk_wr_wait || chk_rd_valid || ck_chk_open;
    progress = chk_wr_fired || chk_rd_fired || (chk_r_valid && chk_r_ready) ||
        (chk_b_valid && chk_b_ready);
    if (progress) begin
      model_count = 0;
    end else if (chk_waits && !main_waits && !ck_chk_open && !halt && main_blocked) begin
      model_excused++;
      if (model_count != 0) model_held++;
    end else if ((main_waits || chk_waits) && !halt) begin
      model_count++;
      if (model_count == int'(stall_timeout)) begin
        model_due  = 1;
        model_done = 1;
      end
    end
  endtask

  task automatic observe();
    int lag;
    main_wr_fired = main_wr_valid && main_wr_ready;
    chk_wr_fired  = chk_wr_valid && chk_wr_ready;
    main_rd_fired = main_rd_valid && main_rd_ready;
    chk_rd_fired  = chk_rd_valid && chk_rd_ready;
    if (!rst_n) return;
    if (model_on) stall_model();

    // main beats not yet taken by the checker, of the checker's epoch parity and in all
    if (!halt && !discard) begin
      int n;
      n = 0;
      for (int i = chk_wi; i < main_wi; i++) if (main_wl[i].epoch[0] == epoch_chk[0]) n++;
      if (int'(skew_count) != n) begin
        $error("skew count %0d for epoch %0d, expected %0d", skew_count, epoch_chk, n);
        errors++;
      end
      if (int'(skew_total) != main_wi - chk_wi) begin
        $error("skew total %0d, expected %0d", skew_total, main_wi - chk_wi);
        errors++;
      end
      skew_counts_checked++;
      if (n != main_wi - chk_wi) skew_counts_apart++;
    end

    // write beats
    if (main_wr_valid && main_wr_ready) begin
      if (main_wr.last) begin
        b_todo.push_back('{b: '{id: core_id_t'(rnd(0, 3)), resp: RespOkay},
                         seq: seq_t'(main_wr_bursts)});
        if (main_wr.attr.atop[AtopW-1]) begin
          rbeat_t rb;
          rb.r.id = core_id_t'(rnd(4, 7));
          rb.r.data = {$urandom, $urandom, $urandom, $urandom};
          rb.r.resp = RespOkay;
          rb.r.last = 1'b1;
          rb.seq = seq_t'(main_wr_bursts);
          rb.by_write = 1'b1;
          rb.read = -1;
          r_todo.push_back(rb);
          resv++;
          if (resv > ReplDepth) begin
            $error("read reservation %0d exceeds %0d beats", resv, ReplDepth);
            errors++;
          end
        end
        main_wr_bursts++;
      end
      main_wi++;
    end
    if (chk_wr_valid && chk_wr_ready) begin
      err_kind_e k;
      if (chk_wi >= main_wi) begin
        $error("checker write %0d accepted before the main write existed", chk_wi);
        errors++;
      end
      k = wr_kind(main_wl[chk_wi], chk_wl[chk_wi]);
      if (k != ErrNone && !mm_expect) begin
        mm_expect = 1;
        mm_kind   = k;
        mm_addr   = main_wl[chk_wi].addr;
      end
      if (chk_wr.last && k == ErrNone) chk_wr_bursts++;
      chk_wi++;
    end
    lag = main_wi - chk_wi;
    if (lag > max_lag) max_lag = lag;
    if (main_wi - chk_wi > SkewDepth) begin
      $error("skew of %0d beats exceeds %0d", main_wi - chk_wi, SkewDepth);
      errors++;
    end

    // read records
    if (main_rd_valid && main_rd_ready) begin
      resv += int'(main_rd.attr.len) + 1;
      if (resv > ReplDepth) begin
        $error("read reservation %0d exceeds %0d beats", resv, ReplDepth);
        errors++;
      end
      for (int i = 0; i <= int'(main_rd.attr.len); i++) begin
        rbeat_t rb;
        rb.r.id = main_rd.id;
        rb.r.data = {$urandom, $urandom, $urandom, $urandom};
        rb.r.resp = chance(5) ? RespSlvErr : RespOkay;
        rb.r.last = (i == int'(main_rd.attr.len));
        rb.seq = seq_t'(main_ri);
        rb.by_write = 1'b0;
        rb.read = main_ri;
        r_todo.push_back(rb);
      end
      main_ri++;
    end
    if (chk_rd_valid && chk_rd_ready) begin
      cmp_rd_t m;
      cmp_rd_t c;
      if (chk_ri >= main_ri) begin
        $error("checker read %0d accepted before the main read existed", chk_ri);
        errors++;
      end
      m = main_rl[chk_ri];
      c = chk_rl[chk_ri];
      if ((m.id != c.id || m.addr != c.addr || m.attr != c.attr) && !mm_expect) begin
        mm_expect = 1;
        mm_kind   = ErrMmRead;
        mm_addr   = m.addr;
      end else begin
        chk_reads++;
      end
      chk_ri++;
    end

    // replicated responses
    if (repl_r_valid) begin
      r_given.push_back(repl_r);
      r_todo.delete(r_pick);
    end
    if (repl_b_valid) begin
      b_given.push_back(repl_b);
      b_todo.delete(b_pick);
    end

    // checker responses, exactly in the main order and only after the matching request
    if (chk_r_valid && chk_r_ready) begin
      if (r_given.size() == 0) begin
        $error("checker r beat with no main beat given");
        errors++;
      end else begin
        repl_r_t e;
        e = r_given.pop_front();
        if (chk_r !== e.r) begin
          $error("checker r beat %0d: got %p, expected %p", chk_r_seen, chk_r, e.r);
          errors++;
        end
        if (e.by_write && int'(e.seq) >= chk_wr_bursts) begin
          $error("checker r beat of atomic write %0d given before that write compared", e.seq);
          errors++;
        end
        if (!e.by_write && int'(e.seq) >= chk_reads) begin
          $error("checker r beat of read %0d given before that read compared (%0d compared)",
                 e.seq, chk_reads);
          errors++;
        end
        resv--;
      end
      chk_r_seen++;
    end
    if (chk_b_valid && chk_b_ready) begin
      if (b_given.size() == 0) begin
        $error("checker b with no main b given");
        errors++;
      end else begin
        repl_b_t e;
        e = b_given.pop_front();
        if (chk_b !== e.b) begin
          $error("checker b %0d: got id %0d, expected id %0d", chk_b_seen, chk_b.id, e.b.id);
          errors++;
        end
        if (int'(e.seq) >= chk_wr_bursts) begin
          $error("checker b of write %0d given before its last beat compared", e.seq);
          errors++;
        end
      end
      chk_b_seen++;
    end

    // checkpoint words
    if (ctrl_main.ckpt_valid && ckpt_ready_main) ck_main_idx++;
    if (ctrl_chk.ckpt_valid && ckpt_ready_chk) ck_chk_idx++;
    if (ctrl_main.marker) ck_main_open = 1;
    if (ctrl_chk.marker) ck_chk_open = 1;

    // mismatch reports
    if (mismatch.valid) begin
      if (mm_seen) begin
        $error("second mismatch report before discard (kind %0d)", mismatch.kind);
        errors++;
      end
      mm_seen = 1;
      mm_seen_kind = mismatch.kind;
      mm_seen_addr = mismatch.addr;
    end
    if (ecc.valid) ecc_seen++;
    if (inj_done) inj_seen++;
  endtask

  task automatic cycle();
    @(negedge clk);
    drive();
    #1;
    observe();
  endtask

  always @(posedge clk) begin
    cycles++;
    if (cycles > Watchdog) begin
      $error("watchdog: test hung");
      $fatal(1, "TEST FAILED");
    end
  end

  task automatic idle_inputs();
    main_wr_valid = 0;
    chk_wr_valid = 0;
    chk_wr_wait = 0;
    main_rd_valid = 0;
    chk_rd_valid = 0;
    main_blocked = 0;
    hold_wr = 0;
    hold_rd = 0;
    repl_r_valid = 0;
    repl_b_valid = 0;
    main_wr = '0;
    chk_wr = '0;
    main_rd = '0;
    chk_rd = '0;
    repl_r = '0;
    repl_b = '0;
    chk_r_ready = 0;
    chk_b_ready = 0;
    ctrl_main = '0;
    ctrl_chk = '0;
    ckpt_ready_main = 0;
    ckpt_ready_chk = 0;
  endtask

  task automatic set_policy(int mw, int cw, int mr, int cr, int rp, int rr, int br, int cap);
    main_w_pct = mw;
    chk_w_pct = cw;
    main_r_pct = mr;
    chk_r_pct = cr;
    repl_pct = rp;
    rready_pct = rr;
    bready_pct = br;
    lag_cap = cap;
  endtask

  // rollback of the pair: halt with a discard pulse, then the tb forgets its lists
  task automatic do_discard();
    @(negedge clk);
    idle_inputs();
    halt = 1;
    discard = 1;
    @(negedge clk);
    discard = 0;
    repeat (3) @(negedge clk);
    halt = 0;
    clear_model();
    @(negedge clk);
  endtask

  task automatic run_until_drained(string what, int limit);
    int n;
    n = 0;
    while (n < limit && (main_wi < main_wl.size() || chk_wi < chk_wl.size() ||
                         main_ri < main_rl.size() || chk_ri < chk_rl.size() ||
                         r_todo.size() != 0 || r_given.size() != 0 || b_todo.size() != 0 ||
                         b_given.size() != 0)) begin
      cycle();
      n++;
    end
    if (n >= limit) begin
      $error("%s: traffic did not drain (w %0d/%0d %0d/%0d r %0d/%0d %0d/%0d rb %0d/%0d b %0d/%0d)",
             what, main_wi, main_wl.size(), chk_wi, chk_wl.size(), main_ri, main_rl.size(), chk_ri,
             chk_rl.size(), r_todo.size(), r_given.size(), b_todo.size(), b_given.size());
      errors++;
    end
    repeat (4) cycle();
  endtask

  // no signature result exists until both cores' checkpoints of an epoch were taken
  task automatic expect_no_signature(string what);
    if (status.sig_valid || status.sig_equal) begin
      $error("%s: a signature result (valid %0b equal %0b) before any checkpoint", what,
             status.sig_valid, status.sig_equal);
      errors++;
    end
  endtask

  task automatic expect_no_mismatch(string what);
    if (mm_seen) begin
      $error("%s: unexpected mismatch kind %0d addr %h", what, mm_seen_kind, mm_seen_addr);
      errors++;
    end
  endtask

  task automatic expect_mismatch(string what, int limit);
    int n;
    n = 0;
    while (!mm_seen && n < limit) begin
      cycle();
      n++;
    end
    if (!mm_expect) begin
      $error("%s: model expected no mismatch", what);
      errors++;
    end else if (!mm_seen) begin
      $error("%s: no mismatch reported, expected kind %0d", what, mm_kind);
      errors++;
    end else if (mm_seen_kind != mm_kind || mm_seen_addr != mm_addr) begin
      $error("%s: mismatch kind %0d addr %h, expected kind %0d addr %h", what, mm_seen_kind,
             mm_seen_addr, mm_kind, mm_addr);
      errors++;
    end
  endtask

  // tests
  task automatic test_skew_fill();
    int accepted;
    do_discard();
    for (int i = 0; i < SkewDepth + 8; i++) add_write(1, 4'd3);
    set_policy(100, 0, 0, 0, 100, 100, 100, -1);
    repeat (SkewDepth + 40) cycle();
    accepted = main_wi;
    if (accepted != SkewDepth) begin
      $error("skew fill: %0d beats accepted with the checker idle, expected %0d", accepted,
             SkewDepth);
      errors++;
    end
    if (!status.pend_valid || status.pend_epoch != 4'd3) begin
      $error("skew fill: pend %0b epoch %0d, expected epoch 3", status.pend_valid,
             status.pend_epoch);
      errors++;
    end
    set_policy(100, 100, 0, 0, 100, 100, 100, -1);
    run_until_drained("skew fill", 2000);
    if (status.pend_valid) begin
      $error("skew fill: pend still valid after every write matched");
      errors++;
    end
    expect_no_mismatch("skew fill");
  endtask

  task automatic test_random(int writes, int reads, string what);
    int w;
    int r;
    epoch_t ep;
    ep = epoch_t'(rnd(0, 15));
    w  = 0;
    r  = 0;
    while (w < writes || r < reads) begin
      if (w < writes && (r >= reads || chance(60))) begin
        add_write(rnd(1, 4), ep);
        w++;
      end else begin
        add_read(rnd(0, 3), ep);
        r++;
      end
      if (chance(3)) ep++;
    end
    max_lag = 0;
    // phases with the checker stopped, slow, then fast, so the lag runs from 0 to 32
    // the checker's epoch selects the skew count and moves between phases
    for (int phase = 0; phase < 6 && main_wi < main_wl.size(); phase++) begin
      epoch_chk = epoch_t'(rnd(0, 15));
      set_policy(rnd(50, 100), (phase % 2) ? rnd(70, 100) : rnd(0, 20), rnd(30, 90), rnd(30, 90),
                 rnd(40, 100), rnd(30, 100), rnd(30, 100), -1);
      repeat (rnd(50, 200)) cycle();
    end
    set_policy(100, 80, 80, 80, 90, rnd(40, 100), rnd(40, 100), -1);
    run_until_drained(what, 20000);
    epoch_chk = '0;
    expect_no_mismatch(what);
    if (chk_r_seen == 0 || chk_b_seen == 0) begin
      $error("%s: no checker responses seen", what);
      errors++;
    end
  endtask

  task automatic test_field(string what, int field);
    do_discard();
    add_write(2, 4'd1);
    case (field)
      0: chk_wl[1].addr[7] ^= 1'b1;
      1: chk_wl[1].data[100] ^= 1'b1;
      2: chk_wl[1].strb[3] ^= 1'b1;
      3: chk_wl[1].attr.size ^= 3'd1;
      4: chk_wl[1].last ^= 1'b1;
      5: chk_wl[1].epoch ^= 4'd1;
      6: chk_wl[1].attr.cache[2] ^= 1'b1;
      7: chk_wl[1].attr.prot[1] ^= 1'b1;
      default: ;
    endcase
    set_policy(100, 100, 0, 0, 100, 100, 100, -1);
    expect_mismatch(what, 100);
    if (field inside {6, 7} && mm_seen_kind != ErrMmAttr) begin
      $error("%s: mismatch kind %0d, expected ErrMmAttr", what, mm_seen_kind);
      errors++;
    end
    if (chk_b_seen != 0) begin
      $error("%s: checker b given for a mismatching write", what);
      errors++;
    end
  endtask

  task automatic test_read_field(string what, int field);
    do_discard();
    add_read(1, 4'd2);
    case (field)
      0: chk_rl[0].id ^= 4'd1;
      1: chk_rl[0].addr[20] ^= 1'b1;
      2: chk_rl[0].attr.len ^= 8'd2;
      3: chk_rl[0].attr.cache[0] ^= 1'b1;
      4: chk_rl[0].attr.prot[2] ^= 1'b1;
      default: ;
    endcase
    set_policy(0, 0, 100, 100, 100, 100, 100, -1);
    if (field < 5) begin
      expect_mismatch(what, 100);
      if (chk_r_seen != 0) begin
        $error("%s: checker r given for a mismatching read", what);
        errors++;
      end
    end else begin
      chk_rl[0].epoch = main_rl[0].epoch + 4'd1;
      run_until_drained(what, 200);
      expect_no_mismatch(what);
    end
  endtask

  task automatic test_timeout();
    int n;
    do_discard();
    stall_timeout = 16'd64;
    add_write(1, 4'd0);
    set_policy(100, 0, 0, 0, 100, 100, 100, -1);
    n = 0;
    while (!mm_seen && n < 200) begin
      cycle();
      n++;
    end
    if (!mm_seen || mm_seen_kind != ErrTimeout) begin
      $error("timeout: no timeout report after %0d cycles", n);
      errors++;
    end else if (n < 64 || n > 64 + 8) begin
      $error("timeout: reported after %0d cycles, expected 64 to 72", n);
      errors++;
    end

    // no count while halted
    do_discard();
    add_write(1, 4'd0);
    repeat (4) cycle();
    halt = 1;
    repeat (300) cycle();
    expect_no_mismatch("timeout under halt");
    do_discard();

    // a checker request with no main entry times out too
    add_write(1, 4'd0);
    main_wl.delete();
    set_policy(0, 100, 0, 0, 100, 100, 100, -1);
    chk_wr_valid = 1;
    chk_wr = chk_wl[0];
    n = 0;
    main_wl.push_back(chk_wl[0]);
    main_wi = 1;
    while (!mm_seen && n < 200) begin
      @(negedge clk);
      #1;
      if (mismatch.valid) begin
        mm_seen = 1;
        mm_seen_kind = mismatch.kind;
      end
      n++;
    end
    if (!mm_seen || mm_seen_kind != ErrTimeout || n < 64 || n > 72) begin
      $error("timeout: waiting checker write gave %0b kind %0d after %0d cycles", mm_seen,
             mm_seen_kind, n);
      errors++;
    end
    stall_timeout = 16'(DefaultStallTimeout);
    do_discard();
  endtask

  // runs under the stall model with a short timeout
  task automatic stall_start(int timeout);
    do_discard();
    stall_timeout = 16'(timeout);
    model_on = 1;
    model_timeouts = 0;
    model_excused = 0;
    model_held = 0;
  endtask

  task automatic stall_end(string what, int timeouts);
    if (model_timeouts != timeouts) begin
      $error("%s: %0d timeouts, expected %0d", what, model_timeouts, timeouts);
      errors++;
    end
    model_on = 0;
    stall_timeout = 16'(DefaultStallTimeout);
    do_discard();
  endtask

  // cycles until a mismatch report, 0 if none came within the limit
  task automatic cycles_to_report(int limit, output int n);
    n = 0;
    while (!mm_seen && n < limit) begin
      cycle();
      n++;
    end
    if (!mm_seen) n = 0;
  endtask

  // the checker waits for a main request that the block holds for three timeouts, after
  // some stall cycles in which the main core presented nothing
  task automatic test_held(bit read, int lead_stalls, int timeouts);
    string what;
    int n;
    what = $sformatf("%s held after %0d stall cycles", read ? "read" : "write", lead_stalls);
    stall_start(64);
    if (read) add_read(rnd(0, 3), 4'd2);
    else add_write(1, 4'd2);
    set_policy(0, read ? 0 : 100, 0, read ? 100 : 0, 100, 100, 100, -1);
    repeat (lead_stalls) cycle();
    hold_wr = !read;
    hold_rd = read;
    repeat (3 * 64) cycle();
    if (mm_seen || model_count != lead_stalls || model_excused != 3 * 64) begin
      $error("%s: report %0b, count %0d and %0d cycles excused while held", what, mm_seen,
             model_count, model_excused);
      errors++;
    end
    hold_wr = 0;
    hold_rd = 0;
    set_policy(100, 100, 100, 100, 100, 100, 100, -1);
    if (timeouts == 0) begin
      run_until_drained(what, 300);
      expect_no_mismatch(what);
    end else begin
      // the cycle that takes the main request still stalls the waiting checker
      cycles_to_report(8, n);
      if (n != 2 || mm_seen_kind != ErrTimeout) begin
        $error("%s: report kind %0d in cycle %0d after the release, expected a timeout in 2", what,
               mm_seen_kind, n);
        errors++;
      end
    end
    stall_end(what, timeouts);
  endtask

  // a silent checker times out after exactly the timeout when the main core waits for nothing
  task automatic test_silent(int kind);
    string what;
    int n;
    int expect_n;
    what = $sformatf("silent checker, case %0d", kind);
    stall_start(rnd(20, 100));
    case (kind)
      0: begin
        add_write(1, 4'd1);
        set_policy(100, 0, 0, 0, 100, 0, 0, -1);
      end
      1: begin
        add_read(rnd(0, 3), 4'd1);
        set_policy(0, 0, 100, 0, 100, 0, 0, -1);
      end
      3: begin
        // a compared write whose b is not yet replicated leaves nothing waiting
        add_write(1, 4'd1);
        set_policy(100, 100, 0, 0, 0, 0, 0, -1);
        while (chk_wi == 0) cycle();
        set_policy(0, 0, 0, 0, 0, 0, 0, -1);
        repeat (6) cycle();
        add_write(1, 4'd1);
        set_policy(0, 100, 0, 0, 0, 0, 0, -1);
      end
      default: begin
        add_write(1, 4'd1);
        set_policy(0, 100, 0, 0, 100, 0, 0, -1);
      end
    endcase
    // a main entry waits from the cycle after it is taken, a checker request from its first
    expect_n = int'(stall_timeout) + ((kind >= 2) ? 1 : 2);
    cycles_to_report(expect_n + 20, n);
    if (n != expect_n || mm_seen_kind != ErrTimeout) begin
      $error("%s: report kind %0d in cycle %0d, expected a timeout in cycle %0d (timeout %0d)",
             what, mm_seen_kind, n, expect_n, stall_timeout);
      errors++;
    end
    stall_end(what, 1);
  endtask

  // a checker write that waits at its port with nothing to compare with stalls like a checker
  // request at compare: alone it times out, a blocked main core holds its count, a halt stops it
  task automatic test_write_wait();
    int n;
    int lead;
    stall_start(rnd(20, 100));
    set_policy(0, 0, 0, 0, 100, 100, 100, -1);
    chk_wait_pct = 100;
    cycles_to_report(int'(stall_timeout) + 20, n);
    if (n != int'(stall_timeout) + 1 || mm_seen_kind != ErrTimeout) begin
      $error("write wait: report kind %0d in cycle %0d, expected a timeout in cycle %0d", mm_seen_kind,
             n, int'(stall_timeout) + 1);
      errors++;
    end
    stall_end("write wait", 1);

    // the main write that the checker waits for is held by the block
    stall_start(64);
    lead = rnd(1, 40);
    add_write(1, 4'd2);
    set_policy(0, 0, 0, 0, 100, 100, 100, -1);
    chk_wait_pct = 100;
    repeat (lead) cycle();
    hold_wr = 1;
    repeat (3 * 64) cycle();
    if (mm_seen || model_count != lead || model_excused != 3 * 64) begin
      $error("write wait held: report %0b, count %0d and %0d cycles excused, expected %0d and %0d",
             mm_seen, model_count, model_excused, lead, 3 * 64);
      errors++;
    end
    hold_wr = 0;
    cycles_to_report(100, n);
    if (n != 64 - lead + 1 || mm_seen_kind != ErrTimeout) begin
      $error("write wait held: report kind %0d in cycle %0d after the hold, expected a timeout in %0d",
             mm_seen_kind, n, 64 - lead + 1);
      errors++;
    end
    stall_end("write wait held", 1);

    // no count while halted
    stall_start(64);
    set_policy(0, 0, 0, 0, 100, 100, 100, -1);
    chk_wait_pct = 100;
    halt = 1;
    repeat (3 * 64) cycle();
    if (mm_seen || model_count != 0) begin
      $error("write wait halted: report %0b with count %0d", mm_seen, model_count);
      errors++;
    end
    chk_wait_pct = 0;
    cycle();
    halt = 0;
    stall_end("write wait halted", 0);
  endtask

  // the wait moves between a held write and a held read with no progress, and then restarts
  task automatic test_held_switch();
    int n;
    stall_start(64);
    add_write(1, 4'd3);
    add_read(0, 4'd3);

    // no progress: 20 stall cycles between held phases of both kinds, then the rest
    set_policy(0, 100, 0, 100, 100, 100, 100, -1);
    hold_wr = 1;
    repeat (100) cycle();
    hold_wr = 0;
    repeat (20) cycle();
    set_policy(0, 100, 100, 100, 100, 100, 100, -1);
    hold_rd = 1;
    repeat (100) cycle();
    hold_rd = 0;
    set_policy(0, 100, 0, 100, 100, 100, 100, -1);
    hold_wr = 1;
    repeat (100) cycle();
    hold_wr = 0;
    if (mm_seen || model_count != 20) begin
      $error("held switch: report %0b with count %0d, expected none at 20", mm_seen, model_count);
      errors++;
    end
    cycles_to_report(100, n);
    if (n != 64 - 20 + 1 || mm_seen_kind != ErrTimeout) begin
      $error("held switch: report kind %0d in cycle %0d, expected a timeout in %0d", mm_seen_kind,
             n, 64 - 20 + 1);
      errors++;
    end
    stall_end("held switch", 1);

    // progress between the held phases restarts the count
    stall_start(64);
    add_write(1, 4'd3);
    add_read(0, 4'd3);
    set_policy(0, 100, 0, 100, 100, 100, 100, -1);
    repeat (50) cycle();
    hold_wr = 1;
    repeat (100) cycle();
    hold_wr = 0;
    set_policy(100, 100, 0, 100, 100, 100, 100, -1);
    while (chk_wi == 0) cycle();
    set_policy(0, 100, 100, 100, 100, 100, 100, -1);
    repeat (30) cycle();
    hold_rd = 1;
    repeat (100) cycle();
    hold_rd = 0;
    repeat (20) cycle();
    expect_no_mismatch("held switch with progress");
    run_until_drained("held switch with progress", 300);
    expect_no_mismatch("held switch with progress");
    stall_end("held switch with progress", 0);
  endtask

  // the next main request is blocked while a main entry waits for a silent checker
  task automatic test_blocked_behind(bit read);
    string what;
    int n;
    what = $sformatf("main %s waits behind a blocked one", read ? "read" : "write");
    stall_start(rnd(20, 100));
    if (read) begin
      add_read(rnd(0, 3), 4'd1);
      add_read(rnd(0, 3), 4'd1);
      set_policy(0, 0, 100, 0, 0, 0, 0, -1);
      while (main_ri == 0) cycle();
      hold_rd = 1;
    end else begin
      add_write(1, 4'd1);
      add_write(1, 4'd1);
      set_policy(100, 0, 0, 0, 0, 0, 0, -1);
      while (main_wi == 0) cycle();
      hold_wr = 1;
    end
    cycles_to_report(int'(stall_timeout) + 20, n);
    if (n != int'(stall_timeout) + 1 || mm_seen_kind != ErrTimeout || !main_blocked ||
        model_excused != 0) begin
      $error("%s: kind %0d in cycle %0d, expected a timeout in %0d (blocked %0b, %0d excused)",
             what, mm_seen_kind, n, int'(stall_timeout) + 1, main_blocked, model_excused);
      errors++;
    end
    stall_end(what, 1);
  endtask

  // blocked main core ahead in the checkpoint stream of a silent checker
  task automatic test_blocked_ckpt_main();
    string what;
    int n;
    what = "blocked main ahead in the checkpoint stream";
    stall_start(rnd(20, 60));
    add_write(1, 4'd1);
    set_policy(100, 0, 0, 0, 0, 0, 0, -1);
    hold_wr = 1;
    repeat (8) cycle();
    for (int i = 0; i < CkptWords; i++) ck_main_words.push_back({$urandom, $urandom});
    ctrl_main.retired = count_t'({$urandom, $urandom});
    mark_main = 1;
    cycles_to_report(int'(stall_timeout) + 20, n);
    if (n != int'(stall_timeout) + 2 || mm_seen_kind != ErrTimeout || !main_blocked ||
        model_excused != 0) begin
      $error("%s: kind %0d in cycle %0d, expected a timeout in %0d (blocked %0b, %0d excused)",
             what, mm_seen_kind, n, int'(stall_timeout) + 2, main_blocked, model_excused);
      errors++;
    end
    stall_end(what, 1);
  endtask

  // checker ahead in the checkpoint stream and presenting its write while the main write is
  // blocked: nothing is excused from the cycle after the marker, and the pair times out unless
  // the main checkpoint pairs first
  task automatic test_blocked_ckpt_chk();
    string what;
    logic [63:0] words[$];
    count_t count;
    int n;
    int held;
    what = "blocked main behind the checker's checkpoint";
    stall_start(64);
    epoch_main = 4'd6;
    epoch_chk  = 4'd6;
    for (int i = 0; i < CkptWords; i++) ck_chk_words.push_back({$urandom, $urandom});
    ctrl_chk.retired = count_t'({$urandom, $urandom});
    add_write(1, 4'd7);
    set_policy(100, 100, 0, 0, 100, 100, 100, -1);
    hold_wr  = 1;
    mark_chk = 1;
    cycles_to_report(64 + 20, n);
    if (n != 64 + 2 || mm_seen_kind != ErrTimeout || !main_blocked || model_excused != 1) begin
      $error("%s: kind %0d in cycle %0d, expected a timeout in %0d (blocked %0b, %0d excused)",
             what, mm_seen_kind, n, 64 + 2, main_blocked, model_excused);
      errors++;
    end
    stall_end(what, 1);

    // the main checkpoint comes within the timeout and both streams pair equal
    what = "blocked main behind the checker's checkpoint, paired in time";
    stall_start(1000);
    for (int i = 0; i < CkptWords; i++) words.push_back({$urandom, $urandom});
    count = count_t'({$urandom, $urandom});
    ctrl_main.retired = count;
    ctrl_chk.retired = count;
    ck_chk_words = words;
    add_write(1, 4'd7);
    set_policy(100, 100, 0, 0, 100, 100, 100, -1);
    hold_wr = 1;
    mark_chk = 1;
    held = 0;
    while (ck_chk_idx < CkptWords && held < 800) begin
      cycle();
      held++;
    end
    repeat (64) cycle();
    held += 64;
    if (mm_seen || ck_chk_idx != CkptWords || model_count != held - 1 || model_excused != 1) begin
      $error("%s: report %0b, %0d words sent, count %0d after %0d cycles and %0d excused", what,
             mm_seen, ck_chk_idx, model_count, held, model_excused);
      errors++;
    end

    // the model pairs no streams, so it stops before the main checkpoint
    model_on = 0;
    hold_wr = 0;
    ck_main_words = words;
    mark_main = 1;
    n = 0;
    while (ck_main_idx < CkptWords && n < 1000) begin
      cycle();
      n++;
    end
    run_until_drained(what, 300);
    if (!status.sig_valid || status.sig_epoch != 4'd6 || !status.sig_equal) begin
      $error("%s: sig_valid %0b epoch %0d equal %0b, expected an equal result of epoch 6", what,
             status.sig_valid, status.sig_epoch, status.sig_equal);
      errors++;
    end
    expect_no_mismatch(what);
    stall_end(what, 0);
  endtask

  // blocked main core with its checkpoint result waiting for a checker that stopped inside its
  // own stream; the per-cycle model pairs no streams, so the report is checked against a window
  // that allows for the short pipeline from the last word to the result
  task automatic test_blocked_ckpt_partial();
    string what;
    logic [63:0] words[$];
    count_t count;
    int n;
    what = "blocked main ahead of a checker inside its stream";
    stall_start(rnd(20, 60));
    model_on = 0;
    for (int i = 0; i < CkptWords; i++) words.push_back({$urandom, $urandom});
    count = count_t'({$urandom, $urandom});
    ctrl_main.retired = count;
    ctrl_chk.retired = count;
    ck_main_words = words;
    n = rnd(10, CkptWords - 10);
    ck_chk_words = {};
    for (int i = 0; i <= n; i++) ck_chk_words.push_back(words[i]);
    add_write(1, 4'd1);
    set_policy(100, 0, 0, 0, 0, 0, 0, -1);
    hold_wr = 1;
    mark_main = 1;
    mark_chk = 1;
    n = 0;
    while (ck_main_idx < CkptWords && n < 1000) begin
      cycle();
      n++;
    end
    expect_no_mismatch(what);
    cycles_to_report(int'(stall_timeout) + 20, n);
    if (n < int'(stall_timeout) + 1 || n > int'(stall_timeout) + 4 || mm_seen_kind != ErrTimeout ||
        !main_blocked) begin
      $error("%s: kind %0d in cycle %0d, expected a timeout in %0d to %0d (blocked %0b)", what,
             mm_seen_kind, n, int'(stall_timeout) + 1, int'(stall_timeout) + 4, main_blocked);
      errors++;
    end
    stall_end(what, 0);
  endtask

  // the checker ends its epoch early and its stream is taken, while the main core, with no
  // marker, finishes its loads and then presents a write that the block holds. The checker's copy
  // waits at its port or at compare, and the timeout is reported the timeout after the last load
  // beat taken, or after the marker cycle when there are no loads.
  task automatic test_early_end(bit at_port, int loads);
    string what;
    int n;
    int last;
    what =
        $sformatf("early end, checker write at %s, %0d loads", at_port ? "port" : "compare", loads);
    stall_start(rnd(300, 600));
    epoch_main = 4'd4;
    epoch_chk  = 4'd5;
    for (int i = 0; i < CkptWords; i++) ck_chk_words.push_back({$urandom, $urandom});
    ctrl_chk.retired = count_t'({$urandom, $urandom});
    for (int i = 0; i < loads; i++) add_read(rnd(0, 3), 4'd4);
    add_write(1, 4'd4);
    set_policy(0, at_port ? 0 : 100, 100, 100, 100, 100, 100, -1);
    chk_wait_pct = at_port ? 100 : 0;
    hold_wr = 1;
    mark_chk = 1;
    n = 0;
    last = 1;
    while (!mm_seen && n < int'(stall_timeout) + 1000) begin
      cycle();
      n++;
      if (chk_rd_fired || chk_wr_fired || (chk_r_valid && chk_r_ready) ||
          (chk_b_valid && chk_b_ready)) begin
        last = n;
      end
    end
    if (!mm_seen || mm_seen_kind != ErrTimeout || n != last + int'(stall_timeout) + 1) begin
      $error("%s: report %0b kind %0d in cycle %0d, expected a timeout in %0d (timeout %0d)", what,
             mm_seen, mm_seen_kind, n, last + int'(stall_timeout) + 1, stall_timeout);
      errors++;
    end
    if (chk_reads != loads || r_given.size() != 0 || ck_chk_idx != CkptWords || !main_blocked ||
        model_excused != 1) begin
      $error("%s: %0d loads compared, %0d r beats owed, %0d words sent, blocked %0b, %0d excused",
             what, chk_reads, r_given.size(), ck_chk_idx, main_blocked, model_excused);
      errors++;
    end
    stall_end(what, 1);
    epoch_main = '0;
    epoch_chk  = '0;
  endtask

  // random holds, checker stops and traffic; the model decides every timeout
  task automatic test_stall_random(int budget);
    int spent;
    int n;
    int main_w;
    int main_r;
    int chk_w;
    int chk_r;
    int r_take;
    int b_take;
    epoch_t ep;
    stall_start(rnd(12, 40));
    $display("stall random: timeout %0d", stall_timeout);
    spent = 0;
    ep = '0;
    while (spent < budget) begin
      if (mm_seen) begin
        if (mm_seen_kind != ErrTimeout) begin
          $error("stall random: mismatch kind %0d", mm_seen_kind);
          errors++;
        end
        do_discard();
      end
      while (main_wl.size() - main_wi < 8) add_write(rnd(1, 4), ep);
      while (main_rl.size() - main_ri < 4) add_read(rnd(0, 3), ep);
      if (chance(5)) ep++;
      chk_w  = chance(40) ? 0 : rnd(40, 100);
      chk_r  = chance(40) ? 0 : rnd(40, 100);
      r_take = chance(30) ? 0 : rnd(40, 100);
      b_take = chance(30) ? 0 : rnd(40, 100);
      main_w = rnd(30, 100);
      main_r = rnd(30, 100);

      // a quiet main core lets the checker wait alone before a block
      if (chance(30)) begin
        main_w = 0;
        main_r = 0;
      end
      set_policy(main_w, chk_w, main_r, chk_r, rnd(40, 100), r_take, b_take, -1);
      chk_wait_pct = chance(50) ? 0 : rnd(20, 100);
      hold_wr = chance(40);
      hold_rd = chance(40);
      n = rnd(4, 3 * int'(stall_timeout));
      while (n > 0 && !mm_seen) begin
        cycle();
        n--;
        spent++;
      end
    end
    $display("stall random: %0d timeouts, %0d cycles excused, %0d of them holding a count",
             model_timeouts, model_excused, model_held);
    if (model_timeouts == 0 || model_held == 0) begin
      $error("stall random: %0d timeouts and %0d held counts, expected both", model_timeouts,
             model_held);
      errors++;
    end
    stall_end("stall random", model_timeouts);
  endtask

  task automatic test_ecc(bit repl_target, bit double_bit);
    string what;
    what = $sformatf("ecc %s %s", repl_target ? "repl" : "skew", double_bit ? "double" : "single");
    do_discard();
    ecc_seen = 0;
    inj_seen = 0;
    inj = '0;
    inj.arm = 1'b1;
    inj.target = repl_target ? InjRepl : InjSkew;
    inj.double_bit = double_bit;
    inj.bit_pos = 7'(rnd(0, 71));
    $display("%s bit %0d", what, inj.bit_pos);
    if (repl_target) begin
      add_read(0, 4'd1);
      add_read(0, 4'd1);
    end else begin
      add_write(2, 4'd1);
    end
    set_policy(100, 100, 100, 100, 100, 100, 100, -1);
    for (int n = 0; n < 100; n++) begin
      cycle();
      if (inj_seen != 0) inj.arm = 1'b0;
    end
    if (inj_seen != 1) begin
      $error("%s: inj_done pulsed %0d times", what, inj_seen);
      errors++;
    end
    if (double_bit) begin
      if (!mm_seen || mm_seen_kind != ErrFifoEcc) begin
        $error("%s: no fifo ecc mismatch", what);
        errors++;
      end
    end else begin
      if (ecc_seen != 1) begin
        $error("%s: %0d corrected reports, expected 1", what, ecc_seen);
        errors++;
      end
      expect_no_mismatch(what);
      run_until_drained(what, 500);
    end
    inj = '0;
  endtask

  // errors in the skew, record and replication fifos of one cycle, forced at the decoders
  // kind per fifo: 0 none, 1 corrected, 2 uncorrectable
  task automatic ecc_cycle(int skew_kind, int rec_kind, int repl_kind, bit forced = 0);
    int kinds[3];
    addr_t addrs[3];
    logic [EccSynW-1:0] syns[3];
    cmp_wr_t wr;
    cmp_rd_t rd;
    int first_double;
    int first_single;
    int singles;
    int total;
    string what;
    kinds = '{skew_kind, rec_kind, repl_kind};
    what = $sformatf("ecc skew %0d record %0d replication %0d forced %0b", skew_kind, rec_kind,
                     repl_kind, forced);
    do_discard();
    wr = '0;
    rd = '0;
    wr.addr = addr_t'({$urandom, $urandom});
    rd.addr = addr_t'({$urandom, $urandom});
    addrs = '{wr.addr, rd.addr, '0};
    for (int f = 0; f < 3; f++) syns[f] = EccSynW'($urandom);

    // expected report from the rules: uncorrectable first, then the lowest fifo
    first_double = -1;
    first_single = -1;
    singles = 0;
    total = 0;
    for (int f = 0; f < 3; f++) begin
      if (kinds[f] == 2 && first_double < 0) first_double = f;
      if (kinds[f] == 1 && first_single < 0) first_single = f;
      if (kinds[f] == 1) singles++;
      if (kinds[f] != 0) total++;
    end

    @(negedge clk);
    force dut.skew_ecc_valid = kinds[0] != 0;
    force dut.skew_ecc_double = kinds[0] == 2;
    force dut.skew_ecc_syn = syns[0];
    force dut.skew_ecc_data = wr;
    force dut.rec_ecc_valid = kinds[1] != 0;
    force dut.rec_ecc_double = kinds[1] == 2;
    force dut.rec_ecc_syn = syns[1];
    force dut.rec_ecc_data = rd;
    force dut.r_ecc_valid = kinds[2] != 0;
    force dut.r_ecc_double = kinds[2] == 2;
    force dut.r_ecc_syn = syns[2];
    if (forced) force dut.force_q = 1'b1;
    #1;
    if (forced) begin
      // the forced mismatch leads, every fifo word goes to the fifo report, uncorrectable first
      if (mismatch.valid !== 1'b1 || mismatch.kind != ErrForced || mismatch.multi !== 1'b0
          || mismatch.corr_extra != '0) begin
        $error("%s: mismatch report %p", what, mismatch);
        errors++;
      end
      if (ecc.valid !== 1'b1 || ecc.kind != ErrFifoEcc
          || ecc.corrected !== (first_double < 0)
          || ecc.addr !== addrs[(first_double >= 0) ? first_double : first_single]
          || ecc.syndrome !== syns[(first_double >= 0) ? first_double : first_single]
          || ecc.multi !== (total > 1)
          || int'(ecc.corr_extra) != singles - ((first_double >= 0) ? 0 : 1)) begin
        $error("%s: fifo report %p", what, ecc);
        errors++;
      end
    end else if (first_double >= 0) begin
      if (mismatch.valid !== 1'b1 || mismatch.kind != ErrFifoEcc || mismatch.corrected !== 1'b0
          || mismatch.addr !== addrs[first_double] || mismatch.syndrome !== syns[first_double]
          || mismatch.multi !== (total > 1) || int'(mismatch.corr_extra) != singles) begin
        $error("%s: mismatch report %p", what, mismatch);
        errors++;
      end
      if (ecc.valid !== 1'b0) begin
        $error("%s: corrected report %p beside the uncorrectable one", what, ecc);
        errors++;
      end
    end else begin
      if (mismatch.valid !== 1'b0) begin
        $error("%s: mismatch report %p for corrected words", what, mismatch);
        errors++;
      end
      if (ecc.valid !== 1'b1 || ecc.kind != ErrFifoEcc || ecc.corrected !== 1'b1
          || ecc.addr !== addrs[first_single] || ecc.syndrome !== syns[first_single]
          || ecc.multi !== (singles > 1) || int'(ecc.corr_extra) != singles - 1) begin
        $error("%s: corrected report %p", what, ecc);
        errors++;
      end
    end
    @(negedge clk);
    release dut.skew_ecc_valid;
    release dut.skew_ecc_double;
    release dut.skew_ecc_syn;
    release dut.skew_ecc_data;
    release dut.rec_ecc_valid;
    release dut.rec_ecc_double;
    release dut.rec_ecc_syn;
    release dut.rec_ecc_data;
    release dut.r_ecc_valid;
    release dut.r_ecc_double;
    release dut.r_ecc_syn;
    if (forced) release dut.force_q;
    do_discard();
  endtask

  task automatic test_ecc_several();
    for (int skew_kind = 0; skew_kind < 3; skew_kind++) begin
      for (int rec_kind = 0; rec_kind < 3; rec_kind++) begin
        for (int repl_kind = 0; repl_kind < 3; repl_kind++) begin
          if ((skew_kind != 0) + (rec_kind != 0) + (repl_kind != 0) >= 1) begin
            ecc_cycle(skew_kind, rec_kind, repl_kind);
            ecc_cycle(skew_kind, rec_kind, repl_kind, 1);
          end
        end
      end
    end
  endtask

  // a difference of (a, crc(a)) in the last two words leaves an ecma-182 signature unchanged
  task automatic send_ckpt(bit differ_word, bit differ_count, epoch_t ep, bit collide = 0);
    logic [63:0] words[$];
    count_t count;
    int n;
    count = count_t'({$urandom, $urandom});
    for (int i = 0; i < CkptWords; i++) words.push_back({$urandom, $urandom});
    ck_main_words = words;
    ck_chk_words  = words;
    if (differ_word) begin
      int w;
      logic [63:0] flip;
      w = rnd(0, CkptWords - 1);
      flip = 64'h1 << rnd(0, 63);
      ck_chk_words[w] = ck_chk_words[w] ^ flip;
    end
    if (collide) begin
      logic [63:0] a;
      logic [63:0] one[$];
      a = {$urandom, $urandom};
      one.push_back(a);
      ck_chk_words[CkptWords-2] = ck_chk_words[CkptWords-2] ^ a;
      ck_chk_words[CkptWords-1] = ck_chk_words[CkptWords-1] ^ crc_words(one);
    end
    ck_main_idx = 0;
    ck_chk_idx  = 0;
    epoch_main  = ep;
    epoch_chk   = ep;
    set_policy(0, 0, 0, 0, 0, 100, 100, -1);
    @(negedge clk);
    ctrl_main.marker  = 1'b1;
    ctrl_main.retired = count;
    ctrl_chk.marker   = 1'b0;
    #1;
    @(negedge clk);
    ctrl_main.marker = 1'b0;
    ctrl_chk.marker  = 1'b1;
    ctrl_chk.retired = differ_count ? count + 1 : count;
    #1;
    n = 0;
    while ((ck_main_idx < CkptWords || ck_chk_idx < CkptWords) && n < 1000) begin
      cycle();
      n++;
    end
    repeat (4) cycle();
    if (!status.sig_valid || status.sig_epoch != ep) begin
      $error("signature: sig_valid %0b epoch %0d, expected epoch %0d", status.sig_valid,
             status.sig_epoch, ep);
      errors++;
    end
    if (status.sig_equal != !(differ_word || differ_count)) begin
      $error("signature: sig_equal %0b with word differ %0b count differ %0b", status.sig_equal,
             differ_word, differ_count);
      errors++;
    end
  endtask

  task automatic test_signatures();
    logic [63:0] got;
    // the reference model against the catalogue check value of "123456789"
    got = '0;
    for (int i = 1; i <= 9; i++) got = crc_byte(got, 8'h30 + 8'(i));
    if (got != 64'h6C40_DF5F_0B49_7347) begin
      $error("reference crc model gives %h", got);
      errors++;
    end
    do_discard();
    for (int e = 0; e < 3; e++) begin
      send_ckpt(0, 0, epoch_t'(e));
      expect_no_mismatch("signature equal");
    end
    for (int e = 3; e < 5; e++) begin
      send_ckpt(0, 0, epoch_t'(e), 1);
      expect_no_mismatch("signature of a colliding stream");
    end
    send_ckpt(1, 0, 4'd5);
    if (!mm_seen || mm_seen_kind != ErrMmSig) begin
      $error("signature: differing stream gave no ErrMmSig");
      errors++;
    end
    do_discard();
    send_ckpt(0, 1, 4'd9);
    if (!mm_seen || mm_seen_kind != ErrMmMarker) begin
      $error("signature: differing marker count gave no ErrMmMarker");
      errors++;
    end
    do_discard();
    if (status.sig_valid) begin
      $error("signature: sig_valid survives discard");
      errors++;
    end
  endtask

  // one forced mismatch per arming, for the armed pair only
  task automatic arm_force(pair_t pair, int hold, int expect_done, string what);
    inj_seen = 0;
    @(negedge clk);
    inj = '0;
    inj.arm = 1'b1;
    inj.target = InjMismatch;
    inj.pair = pair;
    #1;
    if (inj_done) inj_seen++;
    repeat (hold) cycle();
    if (inj_seen != expect_done) begin
      $error("%s: inj_done pulsed %0d times, expected %0d", what, inj_seen, expect_done);
      errors++;
    end
  endtask

  task automatic test_force();
    do_discard();
    arm_force(pair_t'(1), 6, 0, "force for another pair");
    inj = '0;
    repeat (3) cycle();
    expect_no_mismatch("force for another pair");

    arm_force('0, 6, 1, "force");
    if (!mm_seen || mm_seen_kind != ErrForced) begin
      $error("forced mismatch not reported");
      errors++;
    end
    do_discard();
    repeat (6) cycle();
    if (inj_seen != 1) begin
      $error("force: the arming fired %0d times", inj_seen);
      errors++;
    end
    expect_no_mismatch("force held armed after discard");
    inj = '0;
    repeat (2) cycle();

    arm_force('0, 1, 1, "force rearmed");
    inj = '0;
    repeat (3) cycle();
    if (!mm_seen || mm_seen_kind != ErrForced) begin
      $error("rearmed forced mismatch not reported");
      errors++;
    end
    do_discard();
  endtask

  task automatic test_pend();
    do_discard();
    add_write(1, 4'd7);
    add_read(0, 4'd8);
    set_policy(100, 0, 100, 0, 0, 100, 100, -1);
    repeat (20) cycle();
    if (!status.pend_valid || status.pend_epoch != 4'd7) begin
      $error("pend: epoch %0d valid %0b, expected 7", status.pend_epoch, status.pend_valid);
      errors++;
    end
    set_policy(100, 100, 100, 0, 0, 100, 100, -1);
    repeat (20) cycle();
    if (!status.pend_valid || status.pend_epoch != 4'd8) begin
      $error("pend: epoch %0d valid %0b after the write matched, expected 8", status.pend_epoch,
             status.pend_valid);
      errors++;
    end
    set_policy(100, 100, 100, 100, 100, 100, 100, -1);
    run_until_drained("pend", 200);
    if (status.pend_valid) begin
      $error("pend: still valid when nothing is unmatched");
      errors++;
    end
  endtask

  // a rollback in the middle of both checkpoint streams, whose rest arrives after the discard
  // with no marker: those words are no stream, and the next epochs compare as usual
  task automatic test_stream_cut();
    logic [63:0] main_rest[$];
    logic [63:0] chk_rest[$];
    int n;
    do_discard();
    for (int i = 0; i < CkptWords; i++) ck_main_words.push_back({$urandom, $urandom});
    ck_chk_words = ck_main_words;
    ck_main_idx  = 0;
    ck_chk_idx   = 0;
    set_policy(0, 0, 0, 0, 0, 100, 100, -1);
    @(negedge clk);
    ctrl_main.marker = 1'b1;
    ctrl_chk.marker  = 1'b1;
    #1;
    n = rnd(20, CkptWords - 4);
    while (ck_main_idx < n || ck_chk_idx < n - 3) cycle();
    main_rest = ck_main_words[ck_main_idx:$];
    chk_rest  = ck_chk_words[ck_chk_idx:$];
    do_discard();
    ck_main_words = main_rest;
    ck_chk_words = chk_rest;
    ck_main_idx = 0;
    ck_chk_idx = 0;
    while (ck_main_idx < ck_main_words.size() || ck_chk_idx < ck_chk_words.size()) cycle();
    repeat (4) cycle();
    if (status.sig_valid) begin
      $error("stream cut: the rest of a discarded stream gave a signature result");
      errors++;
    end
    expect_no_mismatch("stream cut");
    for (int e = 0; e < 3; e++) begin
      send_ckpt(0, 0, epoch_t'(e));
      expect_no_mismatch("after a cut stream");
    end
    do_discard();
  endtask

  task automatic test_discard_mid();
    do_discard();
    for (int i = 0; i < 40; i++) add_write(rnd(1, 4), 4'd2);
    for (int i = 0; i < 20; i++) add_read(rnd(0, 3), 4'd2);
    set_policy(90, 40, 60, 40, 70, 60, 60, -1);
    repeat (rnd(30, 120)) cycle();
    do_discard();
    repeat (3) cycle();
    if (status.pend_valid || chk_wr_ready || chk_rd_ready || chk_r_valid || chk_b_valid ||
        !main_wr_ready || !main_rd_ready) begin
      $error("discard: state left behind (pend %0b chk_wr_ready %0b chk_rd_ready %0b r %0b b %0b)",
             status.pend_valid, chk_wr_ready, chk_rd_ready, chk_r_valid, chk_b_valid);
      errors++;
    end
    test_random(60, 30, "after discard");
  endtask

  task automatic test_reset_mid();
    do_discard();
    for (int i = 0; i < 40; i++) add_write(rnd(1, 4), 4'd2);
    for (int i = 0; i < 20; i++) add_read(rnd(0, 3), 4'd2);
    set_policy(90, 40, 60, 40, 70, 60, 60, -1);
    repeat (rnd(30, 120)) cycle();
    @(negedge clk);
    rst_n = 0;
    idle_inputs();
    main_wr_valid = 1;
    main_rd_valid = 1;
    #1;
    for (int i = 0; i < 3; i++) begin
      if (main_wr_ready || main_rd_ready || chk_wr_ready || chk_rd_ready) begin
        $error("reset: a ready is high while reset is asserted");
        errors++;
      end
      expect_no_signature("reset: in reset");
      @(negedge clk);
      #1;
    end
    clear_model();
    add_write(1, 4'd0);
    add_read(0, 4'd0);
    main_wr = main_wl[0];
    main_rd = main_rl[0];
    rst_n   = 1;
    #1;
    if (!main_wr_ready || !main_rd_ready) begin
      $error("reset: the first cycle after reset does not accept");
      errors++;
    end
    expect_no_signature("reset: first cycle after reset");
    observe();
    set_policy(100, 100, 100, 100, 100, 100, 100, -1);
    run_until_drained("first access after reset", 300);
    expect_no_mismatch("after reset");
    test_random(60, 30, "after reset");
  endtask

  // count-0 markers of both cores, pulsed in the last cycle of reset or in the first after it
  task automatic test_reset_marker(bit in_reset);
    logic [63:0] words[$];
    int n;
    do_discard();
    for (int i = 0; i < CkptWords; i++) words.push_back({$urandom, $urandom});
    ck_main_words = words;
    ck_chk_words  = words;
    ck_main_idx   = 0;
    ck_chk_idx    = 0;
    epoch_main    = '0;
    epoch_chk     = '0;
    set_policy(0, 0, 0, 0, 0, 100, 100, -1);
    @(negedge clk);
    rst_n = 0;
    idle_inputs();
    repeat (2) @(negedge clk);
    if (in_reset) begin
      ctrl_main.marker = 1'b1;
      ctrl_chk.marker = 1'b1;
      ctrl_main.ckpt_valid = 1'b1;
      ctrl_main.ckpt_data = words[0];
      ctrl_chk.ckpt_valid = 1'b1;
      ctrl_chk.ckpt_data = words[0];
      @(negedge clk);
      ctrl_main.marker = 1'b0;
      ctrl_chk.marker = 1'b0;
      rst_n = 1;
    end else begin
      rst_n = 1;
      ctrl_main.marker = 1'b1;
      ctrl_chk.marker = 1'b1;
    end
    #1;
    observe();
    n = 0;
    while ((ck_main_idx < CkptWords || ck_chk_idx < CkptWords) && n < 1000) begin
      cycle();
      n++;
    end
    repeat (4) cycle();
    if (!status.sig_valid || status.sig_epoch != '0 || !status.sig_equal) begin
      $error("reset marker (in reset %0b): sig_valid %0b epoch %0d equal %0b", in_reset,
             status.sig_valid, status.sig_epoch, status.sig_equal);
      errors++;
    end
    expect_no_mismatch("reset marker");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycles = 0;
    skew_counts_checked = 0;
    skew_counts_apart = 0;
    rst_n = 0;
    halt = 0;
    discard = 0;
    inj = '0;
    epoch_main = '0;
    epoch_chk = '0;
    stall_timeout = 16'(DefaultStallTimeout);
    idle_inputs();
    clear_model();
    repeat (3) @(negedge clk);
    expect_no_signature("in reset");
    rst_n = 1;
    repeat (4) begin
      #1;
      expect_no_signature("after reset");
      @(negedge clk);
    end

    test_skew_fill();
    test_random(300, 150, "random");
    test_pend();
    test_field("write address", 0);
    test_field("write data", 1);
    test_field("write strobes", 2);
    test_field("write attributes", 3);
    test_field("write last", 4);
    test_field("write epoch", 5);
    test_field("write cache", 6);
    test_field("write prot", 7);
    test_read_field("read id", 0);
    test_read_field("read address", 1);
    test_read_field("read attributes", 2);
    test_read_field("read cache", 3);
    test_read_field("read prot", 4);
    test_read_field("read epoch differs", 5);
    test_timeout();
    test_held(0, 0, 0);
    test_held(0, 63, 1);
    test_held(1, 0, 0);
    test_held(1, 63, 1);
    for (int kind = 0; kind < 4; kind++) test_silent(kind);
    test_held_switch();
    test_write_wait();
    test_blocked_behind(0);
    test_blocked_behind(1);
    test_blocked_ckpt_main();
    test_blocked_ckpt_chk();
    test_blocked_ckpt_partial();
    for (int at_port = 0; at_port < 2; at_port++) begin
      test_early_end(at_port[0], 0);
      test_early_end(at_port[0], rnd(1, 6));
    end
    test_stall_random(20000);
    test_ecc(0, 0);
    test_ecc(0, 1);
    test_ecc(1, 0);
    test_ecc(1, 1);
    test_ecc_several();
    test_signatures();
    test_force();
    test_discard_mid();
    test_stream_cut();
    test_reset_mid();
    test_reset_marker(1);
    test_reset_marker(0);
    do_discard();
    test_random(400, 200, "random long");
    if (max_lag < SkewDepth - 4) begin
      $error("random: the checker lag reached only %0d beats", max_lag);
      errors++;
    end

    if (skew_counts_checked < 1000) begin
      $error("skew count checked in only %0d cycles", skew_counts_checked);
      errors++;
    end
    if (skew_counts_apart == 0) begin
      $error("the skew count never differed from the total");
      errors++;
    end

    if (errors != 0) begin
      $error("%0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
