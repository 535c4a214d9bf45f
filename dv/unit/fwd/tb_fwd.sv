module tb_fwd;
  import eb_pkg::*;


  localparam int Cycles = 40000;
  localparam int PhaseCycles = 2000;
  localparam int Watchdog = Cycles + 20000;
  localparam int NumLinesUsed = 24;
  localparam logic [AddrW-1:0] BaseAddr = 40'h12_3456_0000;

  logic                        clk;
  logic                        rst_n;
  logic         [NumPairs-1:0] req_valid;
  rd_req_t      [NumPairs-1:0] req;
  logic         [NumPairs-1:0] req_ready;
  logic         [NumPairs-1:0] rsp_valid;
  rd_rsp_t      [NumPairs-1:0] rsp;
  logic         [NumPairs-1:0] rsp_ready;
  logic                        lk_valid;
  fwd_lookup_t                 lk;
  logic                        lk_ready;
  logic                        ov_valid;
  fwd_overlay_t                ov;
  logic                        unpin_valid;
  trk_t                        unpin;
  logic         [NumPairs-1:0] mrd_valid;
  mrd_req_t     [NumPairs-1:0] mrd;
  logic         [NumPairs-1:0] mrd_ready;
  logic                        mrd_rsp_valid;
  pair_t                       mrd_rsp_pair;
  mrd_rsp_t                    mrd_rsp;
  logic                        mrd_rsp_deny;
  logic         [NumPairs-1:0] discard;
  err_evt_t                    err;

  eb_fwd dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_valid_i    (req_valid),
      .req_i          (req),
      .req_ready_o    (req_ready),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .rsp_ready_i    (rsp_ready),
      .lk_valid_o     (lk_valid),
      .lk_o           (lk),
      .lk_ready_i     (lk_ready),
      .ov_valid_i     (ov_valid),
      .ov_i           (ov),
      .unpin_valid_o  (unpin_valid),
      .unpin_o        (unpin),
      .mrd_valid_o    (mrd_valid),
      .mrd_o          (mrd),
      .mrd_ready_i    (mrd_ready),
      .mrd_rsp_valid_i(mrd_rsp_valid),
      .mrd_rsp_pair_i (mrd_rsp_pair),
      .mrd_rsp_i      (mrd_rsp),
      .mrd_rsp_deny_i(mrd_rsp_deny),
      .discard_i      (discard),
      .err_o          (err)
  );

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end
  always #5 clk = ~clk;

  // one main-core read as the testbench sees it
  typedef struct {
    int               pair;
    int               id;
    logic [AddrW-1:0] addr;
    int               len;
    int               size;
    axi_burst_e       burst;
    int               gen;
    int               tag;
    bit               stale;
    bit               ov_seen;
    bit               hit;
    bit               issued;
    int               beats_back;
    int               last_back_cycle;
    bit               unpinned;
    logic [7:0]       ov_data[LineBytes];
    bit               ov_mask[LineBytes];
    axi_resp_e        beat_resp[BeatsPerLine];
    bit               beat_back[BeatsPerLine];
    int               first_beat;
    int               last_beat;
    int               out_beat;
  } read_t;

  read_t reads[int];
  int    next_serial;

  // request order per pair and lookup order overall
  int exp_q[NumPairs][$];
  int lk_q[$];

  // store buffer stand-in with overlays in lookup order and pins by tag
  typedef struct {
    int serial;
    int due;
  } ov_item_t;
  ov_item_t ov_pend[$];
  int tag_serial[MgrReads];
  bit tag_busy[MgrReads];

  // drain stand-in and its manager reads in flight
  typedef struct {
    int serial;
    int pair;
    int tag;
    int beats;
    int sent;
    bit refused;
    bit err_seen;
  } mrd_item_t;

  // manager error records due from the unit, two cycles after the failing beat
  typedef struct {
    int               due;
    int               pair;
    logic [AddrW-1:0] addr;
  } err_item_t;
  err_item_t err_exp[$];
  int cov_err_rec, cov_refused, cov_err_stale;
  mrd_item_t mrd_out[$];
  int mrd_count[NumPairs];
  int mrd_max_seen[NumPairs];
  int credits[NumPairs];

  // presented requests
  bit pres[NumPairs];
  int pres_gen[NumPairs];

  // knobs of the current phase
  int k_req_pct;
  int k_lk_pct;
  int k_ov_min, k_ov_max;
  int k_mask_mode;
  int k_mrd_pct;
  int k_beat_pct;
  int k_rsp_pct;
  int k_discard_pm;
  int k_err_pct;
  int k_shape;
  bit k_stream;

  int cycle;
  int errors;
  int seed;
  int in_reset;
  int stream_cycles, stream_lookups;
  int cov_hit, cov_miss, cov_stale, cov_wrap, cov_narrow, cov_err, cov_reset_first;
  int cov_rsp_beats;
  bit mrd_hold[NumPairs];
  bit rsp_hold[NumPairs];
  int cov_discard_ov, cov_discard_mrd, cov_discard_rsp, cov_stale_issued, cov_stale_unissued;

  function automatic logic [7:0] mem_byte(logic [AddrW-1:0] a);
    logic [31:0] h;
    h = a[31:0] * 32'h9e37_79b1;
    return h[23:16] ^ a[7:0];
  endfunction

  // byte lanes of beat k of an AXI burst, as addresses within the line
  function automatic void beat_lanes(input read_t r, input int k, output int lo, output int hi,
                                     output int line_beat);
    int nb;
    int total;
    int aligned;
    int start;
    int addr_k;
    int wrap_lo;
    nb = 1 << r.size;
    total = nb * (r.len + 1);
    start = int'(r.addr[LineOffW-1:0]);
    aligned = (start / nb) * nb;
    if (r.burst == BurstWrap) begin
      wrap_lo = (start / total) * total;
      addr_k  = aligned + k * nb;
      if (addr_k >= wrap_lo + total) addr_k -= total;
    end else begin
      addr_k = (k == 0) ? start : aligned + k * nb;
    end
    line_beat = addr_k / StrbW;
    lo = addr_k;
    hi = (addr_k / nb) * nb + nb - 1;
  endfunction

  function automatic void request_span(input read_t r, output int lo, output int hi);
    int l, h, b;
    lo = LineBytes;
    hi = -1;
    for (int k = 0; k <= r.len; k++) begin
      beat_lanes(r, k, l, h, b);
      if (l < lo) lo = l;
      if (h > hi) hi = h;
    end
  endfunction

  function automatic read_t new_read();
    read_t r;
    r.pair = 0;
    r.id = 0;
    r.addr = '0;
    r.len = 0;
    r.size = 0;
    r.burst = BurstIncr;
    r.gen = 0;
    r.tag = -1;
    r.stale = 0;
    r.ov_seen = 0;
    r.hit = 0;
    r.issued = 0;
    r.beats_back = 0;
    r.last_back_cycle = 0;
    r.unpinned = 0;
    r.first_beat = 0;
    r.last_beat = 0;
    r.out_beat = 0;
    for (int b = 0; b < LineBytes; b++) begin
      r.ov_data[b] = '0;
      r.ov_mask[b] = 0;
    end
    for (int b = 0; b < BeatsPerLine; b++) begin
      r.beat_resp[b] = RespOkay;
      r.beat_back[b] = 0;
    end
    return r;
  endfunction

  task automatic fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
  endtask

  // a legal core read within one line
  function automatic rd_req_t make_request(int p);
    rd_req_t r;
    int shape;
    int line;
    int size;
    int len;
    int start;
    r = '0;
    line = $urandom_range(NumLinesUsed - 1, 0);
    shape = k_stream ? 1 : (k_shape >= 0 ? k_shape : $urandom_range(5, 0));
    case (shape)
      0: begin
        size  = 4;
        start = $urandom_range(3, 0) * 16;
        len   = $urandom_range(3 - start / 16, 0);
        if ($urandom_range(3, 0) == 0) start += $urandom_range(15, 0);
        r.burst = BurstIncr;
      end
      1: begin
        size  = $urandom_range(3, 0);
        len   = 0;
        start = $urandom_range(LineBytes - 1, 0);
        if ($urandom_range(1, 0) == 0) start = (start >> size) << size;
        r.burst = BurstIncr;
      end
      2: begin
        size = $urandom_range(3, 0);
        len = $urandom_range(3, 1);
        start = $urandom_range(LineBytes / (1 << size) - (len + 1), 0) * (1 << size);
        r.burst = BurstIncr;
      end
      3: begin
        size = 4;
        len = 3;
        start = $urandom_range(3, 0) * 16;
        r.burst = BurstWrap;
      end
      4: begin
        size = 4;
        len = 1;
        start = $urandom_range(3, 0) * 16;
        r.burst = BurstWrap;
      end
      default: begin
        size = $urandom_range(3, 0);
        len = ($urandom_range(1, 0) == 0) ? 1 : 3;
        start = $urandom_range(LineBytes / (1 << size) - 1, 0) * (1 << size);
        r.burst = BurstWrap;
      end
    endcase
    r.id = core_id_t'($urandom);
    r.addr = BaseAddr + AddrW'(line * LineBytes + start);
    r.len = 8'(len);
    r.size = 3'(size);
    r.epoch = epoch_t'($urandom);
    r.gen = 1'(pres_gen[p]);
    return r;
  endfunction

  task automatic new_phase(int phase);
    k_stream = (phase % 6 == 1);
    k_req_pct = $urandom_range(100, 20);
    k_lk_pct = $urandom_range(100, 40);
    k_ov_min = $urandom_range(3, 1);
    k_ov_max = k_ov_min + $urandom_range(6, 0);
    k_mask_mode = $urandom_range(4, 0);
    k_mrd_pct = $urandom_range(100, 30);
    k_beat_pct = $urandom_range(100, 30);
    k_rsp_pct = $urandom_range(100, 20);
    k_discard_pm = (phase % 3 == 0) ? $urandom_range(10, 1) : 0;
    k_err_pct = $urandom_range(10, 0);
    k_shape = ($urandom_range(2, 0) == 0) ? $urandom_range(5, 0) : -1;
    for (int p = 0; p < NumPairs; p++) credits[p] = $urandom_range(DefaultRdCredits, 1);
    if (k_stream) begin
      k_req_pct = 100;
      k_lk_pct = 100;
      k_ov_min = 2;
      k_ov_max = 2;
      k_mask_mode = 5;
      k_rsp_pct = 100;
      k_mrd_pct = 100;
      k_beat_pct = 100;
      k_discard_pm = 0;
      for (int p = 0; p < NumPairs; p++) credits[p] = DefaultRdCredits;
    end
  endtask

  task automatic tb_reset_state();
    reads.delete();
    for (int p = 0; p < NumPairs; p++) begin
      exp_q[p].delete();
      pres[p] = 0;
      mrd_count[p] = 0;
      mrd_hold[p] = 0;
      rsp_hold[p] = 0;
    end
    lk_q.delete();
    ov_pend.delete();
    mrd_out.delete();
    err_exp.delete();
    for (int t = 0; t < MgrReads; t++) tag_busy[t] = 0;
    req_valid = '0;
    lk_ready = 1'b0;
    ov_valid = 1'b0;
    mrd_ready = '0;
    mrd_rsp_valid = 1'b0;
    mrd_rsp_deny = 1'b0;
    rsp_ready = '0;
    discard = '0;
  endtask

  // inputs of this cycle
  int ov_send_serial;
  int beat_pick;

  task automatic drive();
    // requests, held until taken
    for (int p = 0; p < NumPairs; p++) begin
      if (!pres[p] && $urandom_range(99, 0) < k_req_pct) begin
        req[p]  = make_request(p);
        pres[p] = 1;
      end
      req_valid[p] = pres[p];
    end

    // rollback of a pair
    discard = '0;
    for (int p = 0; p < NumPairs; p++) begin
      if ($urandom_range(999, 0) < k_discard_pm) discard[p] = 1'b1;
    end

    lk_ready = ($urandom_range(99, 0) < k_lk_pct);

    // overlay of the oldest lookup once due
    ov_valid = 1'b0;
    ov_send_serial = -1;
    if (ov_pend.size() > 0 && ov_pend[0].due <= cycle) begin
      int s;
      int lo, hi;
      int mode;
      s = ov_pend[0].serial;
      request_span(reads[s], lo, hi);
      mode = (k_mask_mode == 4) ? $urandom_range(3, 0) : k_mask_mode;
      for (int b = 0; b < LineBytes; b++) begin
        reads[s].ov_data[b] = 8'($urandom);
        case (mode)
          0: reads[s].ov_mask[b] = (b >= lo && b <= hi) || ($urandom_range(3, 0) == 0);
          1: reads[s].ov_mask[b] = 1'b0;
          5: reads[s].ov_mask[b] = 1'b1;
          2: reads[s].ov_mask[b] = ($urandom_range(7, 0) == 0);
          default: reads[s].ov_mask[b] = ($urandom_range(1, 0) == 0);
        endcase
        if (mode == 0 && b == lo && $urandom_range(7, 0) == 0) reads[s].ov_mask[b] = 1'b0;
        ov.data[8*b+:8] = reads[s].ov_data[b];
        ov.mask[b] = reads[s].ov_mask[b];
      end
      ov.tag = trk_t'(reads[s].tag);
      ov_valid = 1'b1;
      ov_send_serial = s;
    end

    // drain stand-in, credits and ready
    for (int p = 0; p < NumPairs; p++) begin
      mrd_ready[p] = (mrd_count[p] < credits[p]) && ($urandom_range(99, 0) < k_mrd_pct);
    end

    // one manager beat a cycle, trackers out of order
    mrd_rsp_valid = 1'b0;
    beat_pick = -1;
    if (mrd_out.size() > 0 && $urandom_range(99, 0) < k_beat_pct) begin
      int i;
      int s;
      int lb;
      axi_resp_e resp;
      i = $urandom_range(mrd_out.size() - 1, 0);
      s = mrd_out[i].serial;
      lb = reads[s].first_beat + mrd_out[i].sent;
      resp = ($urandom_range(99, 0) < k_err_pct) ? RespSlvErr : RespOkay;
      if ($urandom_range(99, 0) < k_err_pct / 2 + 1 && resp != RespOkay) resp = RespDecErr;
      // a read that the drain's firewall refused comes back as slverr on every beat
      if (mrd_out[i].sent == 0) mrd_out[i].refused = $urandom_range(99, 0) < k_err_pct / 2;
      if (mrd_out[i].refused) resp = RespSlvErr;
      mrd_rsp_deny = mrd_out[i].refused;
      for (int b = 0; b < StrbW; b++) begin
        mrd_rsp.data[8*b+:8] =
            mem_byte({reads[s].addr[AddrW-1:LineOffW], LineOffW'(0)} + AddrW'(lb * StrbW + b));
      end
      mrd_rsp.tag = trk_t'(mrd_out[i].tag);
      mrd_rsp.resp = resp;
      mrd_rsp.last = (mrd_out[i].sent + 1 == mrd_out[i].beats);
      mrd_rsp_pair = pair_t'(mrd_out[i].pair);
      mrd_rsp_valid = 1'b1;
      beat_pick = i;
    end

    for (int p = 0; p < NumPairs; p++) rsp_ready[p] = ($urandom_range(99, 0) < k_rsp_pct);
  endtask

  // one response beat at the capture side
  task automatic check_response(int p);
    int s;
    int lo, hi, lb;
    read_t r;
    if (exp_q[p].size() == 0) begin
      fail($sformatf("pair %0d response with no read outstanding", p));
      return;
    end
    s = exp_q[p][0];
    r = reads[s];
    beat_lanes(r, r.out_beat, lo, hi, lb);
    if (!r.ov_seen) fail($sformatf("pair %0d response before its overlay", p));
    if (!r.hit && !r.beat_back[lb]) fail($sformatf("pair %0d response before its data", p));
    if (int'(rsp[p].id) != r.id)
      fail($sformatf("pair %0d id %0d expected %0d", p, rsp[p].id, r.id));
    if (int'(rsp[p].gen) != r.gen) fail($sformatf("pair %0d gen mismatch", p));
    if (rsp[p].last !== (r.out_beat == r.len)) fail($sformatf("pair %0d last mismatch", p));
    if (r.hit) begin
      if (rsp[p].resp !== RespOkay) fail($sformatf("pair %0d hit with resp %0d", p, rsp[p].resp));
    end else if (rsp[p].resp !== r.beat_resp[lb]) begin
      fail($sformatf("pair %0d resp %0d expected %0d", p, rsp[p].resp, r.beat_resp[lb]));
    end
    for (int a = lo; a <= hi; a++) begin
      logic [7:0] want;
      int lane;
      lane = a % StrbW;
      want = r.ov_mask[a] ? r.ov_data[a] :
          mem_byte({r.addr[AddrW-1:LineOffW], LineOffW'(0)} + AddrW'(a));
      if (rsp[p].data[8*lane+:8] !== want) begin
        fail($sformatf(
             "pair %0d serial %0d byte %0d got %02x expected %02x (ov %0d)",
             p,
             s,
             a,
             rsp[p].data[8*lane+:8],
             want,
             r.ov_mask[a]
             ));
      end
    end
    cov_rsp_beats++;
    reads[s].out_beat++;
    if (r.out_beat == r.len) void'(exp_q[p].pop_front());
  endtask

  // transfers that take place at the coming clock edge
  task automatic sample ();
    // manager error records: exactly one per failing read, in its cycle
    if (err_exp.size() > 0 && err_exp[0].due < cycle) begin
      fail($sformatf("pair %0d manager error record at %h missing", err_exp[0].pair, err_exp[0].addr));
      void'(err_exp.pop_front());
    end
    if (err.valid) begin
      if (err_exp.size() == 0 || err_exp[0].due != cycle) begin
        fail($sformatf("unexpected error record of pair %0d at %h", err.pair, err.addr));
      end else begin
        if (err.kind != ErrMgrResp || int'(err.pair) != err_exp[0].pair || err.addr !== err_exp[0].addr ||
            err.multi || err.corrected || err.corr_extra != '0 || err.syndrome != '0)
          fail($sformatf("error record kind %0d pair %0d addr %h, expected pair %0d addr %h",
                         err.kind, err.pair, err.addr, err_exp[0].pair, err_exp[0].addr));
        void'(err_exp.pop_front());
        cov_err_rec++;
      end
    end
    // discard marks every read of the pair stale
    for (int p = 0; p < NumPairs; p++) begin
      if (discard[p]) begin
        if (ov_valid && reads[ov_send_serial].pair == p) cov_discard_ov++;
        if (mrd_hold[p]) cov_discard_mrd++;
        if (rsp_hold[p]) cov_discard_rsp++;
        for (int i = 0; i < exp_q[p].size(); i++) begin
          if (reads[exp_q[p][i]].issued) cov_stale_issued++;
          else if (reads[exp_q[p][i]].ov_seen && !reads[exp_q[p][i]].hit) cov_stale_unissued++;
        end
        for (int i = 0; i < exp_q[p].size(); i++) begin
          reads[exp_q[p][i]].stale = 1;
          cov_stale++;
        end
        exp_q[p].delete();
      end
    end

    // capture side
    for (int p = 0; p < NumPairs; p++) begin
      if (rsp_valid[p] && rsp_ready[p]) begin
        if (discard[p]) fail($sformatf("pair %0d response taken in its discard cycle", p));
        else check_response(p);
      end
    end

    // lookup
    if (lk_valid && lk_ready) begin
      if (lk_q.size() == 0) begin
        fail("lookup with no accepted read");
      end else begin
        int s;
        int t;
        s = lk_q.pop_front();
        t = int'(lk.tag);
        if (int'(lk.pair) != reads[s].pair) fail("lookup pair mismatch");
        if (lk.line !== reads[s].addr[AddrW-1:LineOffW]) fail("lookup line mismatch");
        if (tag_busy[t]) fail($sformatf("lookup reuses tag %0d before its unpin", t));
        tag_busy[t]   = 1;
        tag_serial[t] = s;
        reads[s].tag  = t;
        ov_pend.push_back('{serial: s, due: cycle + $urandom_range(k_ov_max, k_ov_min)});
        if (ov_pend.size() > 1 && ov_pend[$].due <= ov_pend[$-1].due)
          ov_pend[$].due = ov_pend[$-1].due + 1;
        if (k_stream) stream_lookups++;
      end
    end

    // overlay delivered, so the read is pinned and its cover is known
    if (ov_valid) begin
      int s;
      int lo, hi;
      bit covered;
      ov_item_t item;
      item = ov_pend.pop_front();
      s = item.serial;
      request_span(reads[s], lo, hi);
      covered = 1;
      for (int a = lo; a <= hi; a++) covered &= reads[s].ov_mask[a];
      reads[s].ov_seen = 1;
      reads[s].hit = covered;
      reads[s].first_beat = lo / StrbW;
      reads[s].last_beat = hi / StrbW;
      if (covered) cov_hit++;
      else cov_miss++;
    end

    // manager reads
    for (int p = 0; p < NumPairs; p++) begin
      if (mrd_valid[p] && mrd_ready[p]) begin
        int t;
        int s;
        logic [AddrW-1:0] want_addr;
        t = int'(mrd[p].tag);
        s = tag_serial[t];
        if (discard[p]) fail($sformatf("pair %0d manager read issued in its discard cycle", p));
        if (!tag_busy[t] || reads[s].pair != p)
          fail($sformatf("pair %0d manager read of a foreign tag", p));
        else if (!reads[s].ov_seen || reads[s].hit || reads[s].issued) begin
          fail($sformatf("pair %0d manager read of tag %0d not expected", p, t));
        end else begin
          want_addr = {reads[s].addr[AddrW-1:LineOffW], LineOffW'(reads[s].first_beat * StrbW)};
          if (mrd[p].addr !== want_addr || int'(mrd[p].len) != reads[s].last_beat - reads[s].first_beat ||
              mrd[p].size !== 3'(BeatOffW) || mrd[p].burst !== BurstIncr) begin
            fail($sformatf(
                 "pair %0d manager read %h len %0d size %0d burst %0d, expected %h len %0d",
                 p,
                 mrd[p].addr,
                 mrd[p].len,
                 mrd[p].size,
                 mrd[p].burst,
                 want_addr,
                 reads[s].last_beat - reads[s].first_beat
                 ));
          end
          reads[s].issued = 1;
          mrd_out.push_back('{serial: s, pair: p, tag: t,
                            beats: reads[s].last_beat - reads[s].first_beat + 1, sent: 0,
                            refused: 0, err_seen: 0});
          mrd_count[p]++;
          if (mrd_count[p] > mrd_max_seen[p]) mrd_max_seen[p] = mrd_count[p];
        end
      end
    end

    // manager data
    if (mrd_rsp_valid) begin
      int s;
      int lb;
      s = mrd_out[beat_pick].serial;
      lb = reads[s].first_beat + mrd_out[beat_pick].sent;
      // the core sees slverr for any manager error
      reads[s].beat_resp[lb] = (mrd_rsp.resp == RespOkay) ? RespOkay : RespSlvErr;
      reads[s].beat_back[lb] = 1;
      reads[s].beats_back++;
      if (mrd_rsp.resp != RespOkay) cov_err++;
      if (mrd_rsp_deny) cov_refused++;
      if (mrd_rsp.resp != RespOkay && !mrd_rsp_deny && !mrd_out[beat_pick].err_seen) begin
        mrd_out[beat_pick].err_seen = 1;
        err_exp.push_back('{due: cycle + 2, pair: mrd_out[beat_pick].pair,
                            addr: {reads[s].addr[AddrW-1:LineOffW], LineOffW'(reads[s].first_beat * StrbW)}});
        if (reads[s].stale) cov_err_stale++;
      end
      mrd_out[beat_pick].sent++;
      if (mrd_out[beat_pick].sent == mrd_out[beat_pick].beats) begin
        reads[s].last_back_cycle = cycle;
        mrd_count[mrd_out[beat_pick].pair]--;
        mrd_out.delete(beat_pick);
      end
    end

    // unpin exactly once, and only after the data has returned
    if (unpin_valid) begin
      int t;
      int s;
      t = int'(unpin);
      s = tag_serial[t];
      if (!tag_busy[t] || !reads[s].ov_seen) begin
        fail($sformatf("unpin of tag %0d that holds no pin", t));
      end else begin
        if (reads[s].issued && (reads[s].beats_back != reads[s].last_beat - reads[s].first_beat + 1 ||
                                reads[s].last_back_cycle >= cycle))
          fail($sformatf("unpin of tag %0d before its data returned", t));
        if (!reads[s].issued && !reads[s].hit && !reads[s].stale)
          fail($sformatf("unpin of tag %0d whose read was never issued", t));
        reads[s].unpinned = 1;
        tag_busy[t] = 0;
      end
    end

    // acceptance of new reads
    for (int p = 0; p < NumPairs; p++) begin
      if (req_valid[p] && req_ready[p]) begin
        read_t r;
        r = new_read();
        r.pair = p;
        r.id = int'(req[p].id);
        r.addr = req[p].addr;
        r.len = int'(req[p].len);
        r.size = int'(req[p].size);
        r.burst = req[p].burst;
        r.gen = int'(req[p].gen);
        r.tag = -1;
        r.stale = discard[p];
        if (r.burst == BurstWrap) cov_wrap++;
        if (r.size < BeatOffW) cov_narrow++;
        reads[next_serial] = r;
        if (!discard[p]) exp_q[p].push_back(next_serial);
        lk_q.push_back(next_serial);
        next_serial++;
        pres[p] = 0;
      end
    end

    // a rollback flips the generation and may drop the presented read
    for (int p = 0; p < NumPairs; p++) begin
      mrd_hold[p] = mrd_valid[p] && !mrd_ready[p];
      rsp_hold[p] = rsp_valid[p] && !rsp_ready[p];
      if (discard[p]) begin
        pres_gen[p] ^= 1;
        if ($urandom_range(1, 0) == 0) pres[p] = 0;
      end
    end
  endtask

  task automatic check_idle_in_reset();
    if (req_ready !== '0 || lk_valid !== 1'b0 || rsp_valid !== '0 || mrd_valid !== '0 ||
        unpin_valid !== 1'b0 || err.valid !== 1'b0)
      fail("an output is active in reset");
  endtask

  task automatic apply_reset(int hold);
    rst_n = 1'b0;
    tb_reset_state();
    for (int p = 0; p < NumPairs; p++) begin
      req_valid[p] = 1'b1;
      req[p] = make_request(p);
    end
    lk_ready  = 1'b1;
    rsp_ready = '1;
    mrd_ready = '1;
    repeat (hold) begin
      #1;
      check_idle_in_reset();
      @(negedge clk);
      cycle++;
    end
    rst_n = 1'b1;
  endtask

  // the first cycle after reset takes a read
  task automatic first_cycle_after_reset();
    tb_reset_state();
    req[0] = make_request(0);
    req_valid[0] = 1'b1;
    pres[0] = 1;
    lk_ready = 1'b1;
    #1;
    if (!req_ready[0]) fail("no read taken in the first cycle after reset");
    else cov_reset_first++;
    sample ();
  endtask

  initial begin
    int phase;
    bit draining;
    errors = 0;
    cycle = 0;
    next_serial = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int p = 0; p < NumPairs; p++) begin
      pres_gen[p] = 0;
      mrd_max_seen[p] = 0;
      req[p] = '0;
    end
    new_phase(0);
    @(negedge clk);
    apply_reset(3);
    first_cycle_after_reset();
    @(negedge clk);
    cycle++;

    phase = 0;
    draining = 0;
    while (1) begin
      if (!draining && cycle % PhaseCycles == 0) begin
        phase++;
        new_phase(phase);
      end
      if (!draining && (cycle == Cycles / 3 || cycle == (2 * Cycles) / 3)) begin
        apply_reset($urandom_range(5, 1));
        first_cycle_after_reset();
        @(negedge clk);
        cycle++;
        continue;
      end
      if (cycle >= Cycles && !draining) begin
        draining = 1;
        k_req_pct = 0;
        k_discard_pm = 0;
        k_lk_pct = 100;
        k_mrd_pct = 100;
        k_beat_pct = 100;
        k_rsp_pct = 100;
      end
      drive();
      if (draining) begin
        req_valid = '0;
        for (int p = 0; p < NumPairs; p++) pres[p] = 0;
      end
      #1;
      sample ();
      if (k_stream && !draining) stream_cycles++;
      @(negedge clk);
      cycle++;
      if (draining) begin
        bit busy;
        busy = (lk_q.size() > 0) || (ov_pend.size() > 0) || (mrd_out.size() > 0);
        for (int p = 0; p < NumPairs; p++) busy |= (exp_q[p].size() > 0);
        for (int t = 0; t < MgrReads; t++) busy |= tag_busy[t];
        busy |= (err_exp.size() > 0);
        if (!busy) break;
        if (cycle > Cycles + 5000) begin
          fail("reads still outstanding after the drain period");
          for (int p = 0; p < NumPairs; p++)
          if (exp_q[p].size() > 0) $display("pair %0d waits on %0d reads", p, exp_q[p].size());
          for (int t = 0; t < MgrReads; t++) if (tag_busy[t]) $display("tag %0d still pinned", t);
          break;
        end
      end
    end

    $display("fwd coverage: hits %0d misses %0d stale %0d wrap %0d narrow %0d error beats %0d",
             cov_hit, cov_miss, cov_stale, cov_wrap, cov_narrow, cov_err);
    $display("fwd coverage: response beats %0d, lookups per cycle while streaming %0d/%0d",
             cov_rsp_beats, stream_lookups, stream_cycles);
    $display("fwd coverage: discard with overlay %0d, manager read %0d, response %0d",
             cov_discard_ov, cov_discard_mrd, cov_discard_rsp);
    $display("fwd coverage: stale after issue %0d, stale before issue %0d", cov_stale_issued,
             cov_stale_unissued);
    $display("fwd coverage: manager error records %0d, of stale reads %0d, refused beats %0d",
             cov_err_rec, cov_err_stale, cov_refused);
    for (int p = 0; p < NumPairs; p++)
    $display("fwd coverage: pair %0d most manager reads in flight %0d", p, mrd_max_seen[p]);
    if (cov_discard_ov == 0 || cov_discard_mrd == 0 || cov_discard_rsp == 0 ||
        cov_stale_issued == 0 || cov_stale_unissued == 0) begin
      fail("a discard case was never exercised");
    end
    if (cov_hit == 0 || cov_miss == 0 || cov_stale == 0 || cov_wrap == 0 || cov_narrow == 0 ||
        cov_err == 0 || cov_reset_first < 3 || cov_err_rec == 0 || cov_refused == 0) begin
      fail("a case was never exercised");
    end
    if (stream_cycles == 0 || stream_lookups * 100 < stream_cycles * 90) begin
      fail($sformatf(
           "lookup rate while streaming %0d/%0d is below 0.9 a cycle", stream_lookups, stream_cycles
           ));
    end
    for (int p = 0; p < NumPairs; p++) begin
      if (mrd_max_seen[p] < 2) fail($sformatf("pair %0d never had two reads in flight", p));
    end
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
