`timescale 1ns / 1ps

module tb_io;
  import eb_pkg::*;

  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned ProgLen = 400;
  localparam pair_t Pair = pair_t'(0);

  // program operations, one instruction each, the index is the retired count
  typedef enum int {
    OpNop,
    OpStore,
    OpDevRead,
    OpDevWrite,
    OpAmo,
    OpLr,
    OpSc,
    OpShared
  } op_e;

  typedef struct {
    op_e             kind;
    longint unsigned addr;
    int              len;
    int              size;
    logic [5:0]      atop;
    logic [DataW-1:0] data;
    logic [3:0][DataW-1:0] wdata;
    int              sub;
    bit              wrap;
  } op_t;

  typedef struct {
    logic [DataW-1:0] old;
    axi_resp_e        resp;
    bit               wrote;
    logic [DataW-1:0] wdata;
    logic [StrbW-1:0] wstrb;
  } sh_log_t;

  typedef struct {
    int              epoch;
    int              seq;
    longint unsigned addr;
    int              len;
    logic [3:0][DataW-1:0] data;
    logic [3:0][StrbW-1:0] strb;
  } dw_t;

  typedef struct {
    longint unsigned addr;
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
  } wr_t;

  typedef struct {
    bit               amo;
    bit               young;
    logic [DataW-1:0] data;
    axi_resp_e        resp;
    int               due;
  } fwd_rsp_t;

  typedef struct {
    int               tag;
    longint unsigned  key;
    longint unsigned  addr;
    int               len;
    int               beat;
    int               due;
  } ird_pend_t;

  // dut signals
  logic        clk;
  logic        rst_n;
  logic        io_req_valid;
  io_req_t     io_req;
  logic        io_req_ready;
  logic        io_rsp_valid;
  io_rsp_t     io_rsp;
  logic        io_rsp_ready;
  count_t      retired;
  epoch_t      epoch_main;
  cmp_status_t cmp;
  epoch_view_t view;
  logic        halt;
  logic        discard;
  logic        fenced;
  fw_table_t   fw;
  line_cnt_t   undrained;
  logic        store_close;
  logic        close_front;
  logic        commit_defer;
  logic        store;
  epoch_t      store_epoch;
  logic        dwr_valid;
  mwr_req_t    dwr;
  logic        dwr_ready;
  logic        dwr_rsp_valid;
  mwr_rsp_t    dwr_rsp;
  logic        ird_valid;
  mrd_req_t    ird;
  logic        ird_ready;
  logic        ird_rsp_valid;
  mrd_rsp_t    ird_rsp;
  logic        amo_rd_valid;
  rd_req_t     amo_rd;
  logic        amo_rd_ready;
  logic        cap_rd_fire;
  logic        cap_rd_hold;
  logic        rd_rsp_valid;
  rd_rsp_t     rd_rsp;
  logic        cap_rsp_ready;
  logic        amo_rsp_take;
  logic        amo_wr_valid;
  sb_wr_t      amo_wr;
  logic        amo_wr_ready;
  inj_cfg_t    inj;
  logic        inj_done;
  err_evt_t    err;
  logic        fatal;
  logic        lock_req;
  line_addr_t  lock_line;
  logic        lock_release;
  logic        lock_held;
  logic        res_set;
  line_addr_t  res_set_line;
  logic        res_clear;
  logic        sh_res_valid;
  line_addr_t  sh_res_line;
  logic        close_after;
  count_t      close_after_count;

  eb_io #(
      .Pair(Pair)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .io_req_valid_i (io_req_valid),
      .io_req_i       (io_req),
      .io_req_ready_o (io_req_ready),
      .io_rsp_valid_o (io_rsp_valid),
      .io_rsp_o       (io_rsp),
      .io_rsp_ready_i (io_rsp_ready),
      .retired_i      (retired),
      .epoch_i        (epoch_main),
      .cmp_i          (cmp),
      .view_i         (view),
      .halt_i         (halt),
      .discard_i      (discard),
      .fenced_i       (fenced),
      .undrained_i    (undrained),
      .store_close_o  (store_close),
      .close_front_o  (close_front),
      .commit_defer_o (commit_defer),
      .store_i        (store),
      .store_epoch_i  (store_epoch),
      .dwr_valid_o    (dwr_valid),
      .dwr_o          (dwr),
      .dwr_ready_i    (dwr_ready),
      .dwr_rsp_valid_i(dwr_rsp_valid),
      .dwr_rsp_i      (dwr_rsp),
      .ird_valid_o    (ird_valid),
      .ird_o          (ird),
      .ird_ready_i    (ird_ready),
      .ird_rsp_valid_i(ird_rsp_valid),
      .ird_rsp_i      (ird_rsp),
      .ird_rsp_deny_i (1'b0),
      .amo_rd_valid_o (amo_rd_valid),
      .amo_rd_o       (amo_rd),
      .amo_rd_ready_i (amo_rd_ready),
      .cap_rd_fire_i  (cap_rd_fire),
      .cap_rd_hold_o  (cap_rd_hold),
      .rd_rsp_valid_i (rd_rsp_valid),
      .rd_rsp_i       (rd_rsp),
      .cap_rsp_ready_i(cap_rsp_ready),
      .amo_rsp_take_o (amo_rsp_take),
      .amo_wr_valid_o (amo_wr_valid),
      .amo_wr_o       (amo_wr),
      .amo_wr_ready_i (amo_wr_ready),
      .lock_req_o     (lock_req),
      .lock_line_o    (lock_line),
      .lock_release_o (lock_release),
      .lock_held_i    (lock_held),
      .res_set_o      (res_set),
      .res_line_o     (res_set_line),
      .res_clear_o    (res_clear),
      .res_valid_i    (sh_res_valid),
      .res_line_i     (sh_res_line),
      .close_after_o  (close_after),
      .after_count_o  (close_after_count),
      .inj_i          (inj),
      .inj_done_o     (inj_done),
      .err_o          (err),
      .fatal_o        (fatal)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // bookkeeping
  int seed;
  int errors;
  longint cycle;
  op_t prog[ProgLen];

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // memory regions: 0x1000_0000 private, 0x2000_0000 shared, 0x4000_0000 device
  localparam longint unsigned PrivBase = 64'h1000_0000;
  localparam longint unsigned SharedBase = 64'h2000_0000;
  localparam longint unsigned DevBase = 64'h4000_0000;

  // pair's view of private memory: committed bytes, then each uncommitted epoch's writes
  byte unsigned mem_committed[longint unsigned];
  wr_t epoch_writes[int][$];

  // epoch model
  int ep_cur;
  longint unsigned start_cur;
  int closed_q[$];
  longint unsigned closed_end[$];
  int last_commit_epoch;
  longint unsigned commit_count;
  int commit_seq;
  int epoch_seq[int];
  int epoch_lines[int];
  bit gen;

  // committed lines not yet freed, by commit order
  int lines_q[$];

  // device writes: accepted, by epoch, then released in order
  dw_t dw_q[$];
  int dw_seq;
  bit dw_wait_b;
  dw_t dw_issued;
  int dw_beat;
  bit dw_started;
  bit dw_mid;
  // epochs whose stores follow device writes still without b: epoch -> youngest write seq
  int defer_need[int];
  int dw_done_seq;
  int last_dw_epoch;
  bit boot_commit;

  // i/o log model: count -> logged beats and responses
  logic [3:0][DataW-1:0] log_data[longint unsigned];
  axi_resp_e log_resp[longint unsigned][4];
  int issued_at[longint unsigned];
  int ird_serial;
  int ird_slow;

  // the pair's one reservation, of either region kind
  bit res_valid;
  bit res_shared;
  longint unsigned res_line;

  // shared accesses: log model, lock and reservation of this pair
  sh_log_t sh_log[longint unsigned];
  bit sh_active;
  bit sh_replay;
  longint unsigned sh_c;
  op_t sh_op;
  io_req_t sh_req;
  int sh_window;
  bit sh_wr_seen;
  bit sh_pre_seen;
  longint unsigned lock_c;
  bit lock_grant_pend;
  bit after_pending;
  int shared_done;
  int shared_replays;
  int full_closes;
  bit dwr_stall;
  bit commit_hold;

  // waits at a full hold queue, by the youngest epoch held
  int full_open;
  int full_closed;
  int full_committed;

  // run state
  bit directed;
  bit abort;
  bit rb_request;
  int rollbacks;
  int replays_hit;
  int amo_done;
  int dw_checked;
  int dr_checked;
  int err_mgr_seen;
  bit mgr_err_addr[longint unsigned];
  int err_mgr_expected;
  bit inj_phase;

  function automatic byte unsigned view_byte(longint unsigned a);
    byte unsigned v;
    v = mem_committed.exists(a) ? mem_committed[a] : byte'(a * 7 + 3);
    for (int e = 0; e < 16; e++) begin
      if (epoch_writes.exists(e)) begin
        foreach (epoch_writes[e][i]) begin
          wr_t w;
          w = epoch_writes[e][i];
          if ((a >> 4) == (w.addr >> 4) && w.strb[a & 15]) v = w.data[8*(a&15)+:8];
        end
      end
    end
    return v;
  endfunction

  // the pair's writes of uncommitted epochs are applied in epoch order, oldest first
  function automatic logic [DataW-1:0] view_beat(longint unsigned a);
    logic [DataW-1:0] d;
    longint unsigned base;
    int order[$];
    base = a & ~64'hf;
    for (int b = 0; b < 16; b++) begin
      d[8*b+:8] = mem_committed.exists(base + b) ? mem_committed[base+b] : byte'((base + b) * 7 + 3);
    end
    foreach (closed_q[i]) order.push_back(closed_q[i]);
    order.push_back(ep_cur);
    foreach (order[k]) begin
      if (epoch_writes.exists(order[k])) begin
        foreach (epoch_writes[order[k]][i]) begin
          wr_t w;
          w = epoch_writes[order[k]][i];
          if ((w.addr >> 4) == (base >> 4)) begin
            for (int b = 0; b < 16; b++) if (w.strb[b]) d[8*b+:8] = w.data[8*b+:8];
          end
        end
      end
    end
    return d;
  endfunction

  function automatic logic [DataW-1:0] dev_data(longint unsigned a, int beat, int serial);
    return {32'(serial), 32'(beat), a[63:0]} ^ {4{32'h5a5a_0000 + 32'(serial)}};
  endfunction

  // reference atomic, written apart from the design's unit
  function automatic void amo_ref(input logic [5:0] atop, input int size, input int off,
                                  input logic [DataW-1:0] old_beat, input logic [DataW-1:0] wbeat,
                                  output logic [DataW-1:0] new_beat, output logic [StrbW-1:0] strb,
                                  output bit write, output bit returns);
    int n;
    longint unsigned o;
    longint unsigned v;
    longint unsigned r;
    longint unsigned m;
    longint signed so;
    longint signed sv;
    bit is_cmp;
    is_cmp = (atop == 6'b110001);
    n = is_cmp ? (1 << (size - 1)) : (1 << size);
    m = (n == 8) ? 64'hffff_ffff_ffff_ffff : ((64'h1 << (8 * n)) - 1);
    o = 0;
    v = 0;
    for (int b = 0; b < n; b++) begin
      o |= longint'(old_beat[8*(off+b)+:8]) << (8 * b);
      v |= longint'(wbeat[8*(off+b)+:8]) << (8 * b);
    end
    so = (n == 8) ? longint'(o) : ((o >> (8 * n - 1)) & 1) ? longint'(o | ~m) : longint'(o);
    sv = (n == 8) ? longint'(v) : ((v >> (8 * n - 1)) & 1) ? longint'(v | ~m) : longint'(v);
    write = 1;
    returns = (atop[5:4] == 2'b10) || (atop[5:4] == 2'b11);
    if (atop == 6'b110000) r = v;
    else if (is_cmp) begin
      longint unsigned sw;
      sw = 0;
      for (int b = 0; b < n; b++) sw |= longint'(wbeat[8*((off ^ n)+b)+:8]) << (8 * b);
      r = sw;
      write = (o == v);
    end else begin
      case (atop[2:0])
        3'd0: r = o + v;
        3'd1: r = o & ~v;
        3'd2: r = o ^ v;
        3'd3: r = o | v;
        3'd4: r = (so > sv) ? o : v;
        3'd5: r = (so < sv) ? o : v;
        3'd6: r = (o > v) ? o : v;
        default: r = (o < v) ? o : v;
      endcase
    end
    r &= m;
    new_beat = old_beat;
    strb = '0;
    for (int b = 0; b < n; b++) begin
      new_beat[8*(off+b)+:8] = r[8*b+:8];
      strb[off+b] = 1'b1;
    end
  endfunction

  // program
  function automatic void make_prog();
    for (int i = 0; i < ProgLen; i++) begin
      int pick;
      op_t op;
      op = '{kind: OpNop, default: '0};
      pick = $urandom_range(0, 99);
      op.kind = OpNop;
      if (pick < 20) op.kind = OpStore;
      else if (pick < 34) op.kind = OpDevRead;
      else if (pick < 50) op.kind = OpDevWrite;
      else if (pick < 68) op.kind = OpAmo;
      else if (pick < 74) op.kind = OpLr;
      else if (pick < 80) op.kind = OpSc;
      else if (pick < 90) op.kind = OpShared;
      op.len = 0;
      op.size = 4;
      case (op.kind)
        OpDevRead, OpDevWrite: begin
          op.len = $urandom_range(0, 3);
          op.addr = DevBase + 64'($urandom_range(0, 15)) * 64;
          if (op.len == 0) begin
            op.size = $urandom_range(2, 4);
            op.addr += 64'($urandom_range(0, 3)) * 16;
            op.addr &= ~((64'h1 << op.size) - 1);
          end
        end
        OpAmo, OpLr, OpSc, OpStore: begin
          int kind_pick;
          op.size = $urandom_range(2, 3);
          op.addr = PrivBase + 64'($urandom_range(0, 3)) * 16 + 64'($urandom_range(0, 1)) * 8;
          if (op.size == 2) op.addr += 64'($urandom_range(0, 1)) * 4;
          kind_pick = $urandom_range(0, 10);
          if (kind_pick < 8) op.atop = {2'(kind_pick < 4 ? 2'b01 : 2'b10), 1'b0, 3'($urandom_range(0, 7))};
          else if (kind_pick < 9) op.atop = 6'b110000;
          else begin
            op.atop = 6'b110001;
            op.size = op.size + 1;
            op.addr &= ~((64'h1 << (op.size - 1)) - 1);
          end
        end
        OpShared: begin
          op.sub = $urandom_range(0, 2);
          op.size = $urandom_range(2, 3);
          op.addr = SharedBase + 64'($urandom_range(0, 3)) * 64 + 64'($urandom_range(0, 1)) * 8;
          op.atop = {2'b10, 1'b0, 3'($urandom_range(0, 7))};
          if ($urandom_range(0, 3) == 0) op.atop = 6'b110000;
          if (op.sub != 0) op.atop = '0;
        end
        default: ;
      endcase
      for (int b = 0; b < 4; b++) op.wdata[b] = {$urandom, $urandom, $urandom, $urandom};
      // compare values hit the old value now and then
      op.data = op.wdata[0];
      prog[i] = op;
    end
  endfunction

  // reset values of the driven signals
  task automatic idle_inputs();
    io_req_valid = 1'b0;
    io_req = '0;
    io_req.gen = gen;
    store = 1'b0;
    store_epoch = '0;
  endtask

  // epoch model steps
  function automatic int ep4(int e);
    return e & 15;
  endfunction

  // a fresh epoch with no closed epoch, no held device write and no rollback owed
  task automatic quiet_epoch();
    inj_phase = 1'b1;
    @(negedge clk);
    if (rb_request) begin
      abort = 1'b1;
      rollback();
    end
    if (retired != start_cur) close_epoch();
    while (closed_q.size() != 0 || dw_q.size() != 0 || dw_started || dw_wait_b) @(negedge clk);
  endtask

  task automatic close_epoch();
    while (closed_q.size() != 0 && !abort) @(negedge clk);
    if (abort) return;
    closed_q.push_back(ep_cur);
    closed_end.push_back(retired);
    ep_cur = ep4(ep_cur + 1);
    start_cur = retired;
    epoch_main = epoch_t'(ep_cur);
  endtask

  // commit process, in epoch order, with the deferral checked against the model
  int spurious_defer;

  always @(negedge clk) begin
    view.commit <= 1'b0;
    if (boot_commit) begin
      view.commit <= 1'b1;
      view.commit_epoch <= '0;
      view.commit_count <= '0;
      boot_commit = 1'b0;
    end else if (rst_n && !halt && closed_q.size() != 0 && !abort) begin
      int e;
      bit need;
      e = closed_q[0];
      need = defer_need.exists(e) && (defer_need[e] > dw_done_seq);
      if (need && !commit_defer) begin
        fail($sformatf("epoch %0d may not commit before its device write's b", e));
      end
      if (commit_defer && !need) spurious_defer++;
      else spurious_defer = 0;
      if (spurious_defer > 4) fail($sformatf("commit of epoch %0d deferred without cause", e));
      if (!commit_defer && !cmp.pend_valid && !commit_hold && ($urandom_range(0, 7) == 0)) begin
        void'(closed_q.pop_front());
        commit_count = closed_end.pop_front();
        last_commit_epoch = e;
        commit_seq++;
        epoch_seq[e] = commit_seq;
        view.commit <= 1'b1;
        view.commit_epoch <= epoch_t'(e);
        view.commit_count <= commit_count;
        if (epoch_writes.exists(e)) begin
          foreach (epoch_writes[e][i]) begin
            for (int b = 0; b < 16; b++) begin
              if (epoch_writes[e][i].strb[b]) begin
                mem_committed[(epoch_writes[e][i].addr & ~64'hf) + b] = epoch_writes[e][i].data[8*b+:8];
              end
            end
          end
          epoch_writes.delete(e);
        end
        if (epoch_lines.exists(e)) begin
          for (int l = 0; l < epoch_lines[e]; l++) lines_q.push_back(commit_seq);
          epoch_lines.delete(e);
        end
        if (defer_need.exists(e)) defer_need.delete(e);
        foreach (dw_q[i]) if (dw_q[i].epoch == e) dw_q[i].epoch = -commit_seq;
      end
    end
  end

  // committed lines drain at random; the buffer counts a commit's lines one cycle after it
  int lines_seen;

  always @(negedge clk) begin
    if (lines_q.size() != 0 && $urandom_range(0, 3) == 0) void'(lines_q.pop_front());
    undrained <= line_cnt_t'(lines_seen);
    lines_seen = lines_q.size();
  end

  // compare: the checker matches a record some cycles after it was taken
  int pend_left;

  always @(negedge clk) begin
    if (pend_left > 0) pend_left--;
    cmp.pend_valid <= (pend_left > 0);
  end

  // drain side: device reads
  ird_pend_t ird_q[$];

  always @(negedge clk) begin
    ird_ready <= ($urandom_range(0, 3) != 0);
    ird_rsp_valid <= 1'b0;
    if (ird_q.size() != 0 && ird_q[0].due <= cycle) begin
      ird_pend_t p;
      axi_resp_e resp;
      p = ird_q[0];
      resp = RespOkay;
      if (!inj_phase && ($urandom_range(0, 19) == 0)) resp = ($urandom_range(0, 1) == 0) ? RespSlvErr : RespDecErr;
      ird_rsp_valid <= 1'b1;
      ird_rsp.tag <= trk_t'(p.tag);
      ird_rsp.data <= dev_data(p.addr, p.beat, ird_serial);
      ird_rsp.resp <= resp;
      ird_rsp.last <= (p.beat == p.len);
      if (resp != RespOkay) begin
        err_mgr_expected++;
        mgr_err_addr[p.addr] = 1'b1;
      end
      log_data[p.key][p.beat] = dev_data(p.addr, p.beat, ird_serial);
      log_resp[p.key][p.beat] = (resp == RespOkay) ? RespOkay : RespSlvErr;
      if (p.beat == p.len) void'(ird_q.pop_front());
      else ird_q[0].beat++;
    end
  end

  longint unsigned issued_key;
  mrd_req_t last_ird;
  longint unsigned head_count;
  bit head_active;
  bit rb_issue_ok;

  always @(posedge clk) begin
    if (rst_n && ird_valid && ird_ready) begin
      dr_checked++;
      // a read decided just before a rollback still issues, the checks below held at the decision
      if (!head_active && !rb_issue_ok) fail("device read issued without a waiting access");
      if (head_active && commit_count != head_count) fail($sformatf("device read at %0d issued before its epoch in front committed (%0d)", head_count, commit_count));
      if (head_active && cmp.pend_valid) fail("device read issued before the checker's copy compared");
      if (head_active && lines_q.size() != 0) fail("device read issued before the pair's committed lines were freed");
      if (dw_q.size() != 0 || dw_wait_b || dw_started) fail("device read issued before earlier device writes had their b");
      if (issued_at.exists(head_count)) fail($sformatf("device read at %0d issued twice", head_count));
      // the manager read has the shape of the core's request
      if (ird.addr != addr_t'(prog[head_count].addr) || ird.len != 8'(prog[head_count].len) ||
          ird.size != 3'(prog[head_count].size) ||
          ird.burst != (prog[head_count].wrap ? BurstWrap : BurstIncr))
        fail($sformatf("device read at %0d issued as addr %h len %0d size %0d burst %0d", head_count, ird.addr, ird.len, ird.size, ird.burst));
      last_ird = ird;
      issued_at[head_count] = 1;
      issued_key = head_count;
      rb_issue_ok = 1'b0;
      ird_serial++;
      ird_q.push_back('{tag: int'(ird.tag), key: head_count, addr: prog[head_count].addr, len: prog[head_count].len, beat: 0,
                        due: int'(cycle) + ((ird_slow > 0) ? ird_slow : $urandom_range(2, 30))});
    end
  end

  function automatic void check_issue(string what);
    if (commit_count != sh_c) fail($sformatf("%s at %0d before its epoch in front committed", what, sh_c));
    if (cmp.pend_valid) fail($sformatf("%s before the checker's copy compared", what));
    if (lines_q.size() != 0) fail($sformatf("%s before the pair's committed lines were freed", what));
    if (dw_q.size() != 0 || dw_wait_b || dw_started) fail($sformatf("%s before earlier device writes had their b", what));
  endfunction

  // line lock: granted after a wait, as when another pair holds it
  int lock_wait;
  bit lock_model;

  always @(posedge clk) begin
    if (!rst_n) begin
      lock_model = 1'b0;
    end else if (lock_release) begin
      if (!lock_model) fail("release of a lock not held");
      if (sh_log.exists(lock_c) && sh_log[lock_c].wrote && !(commit_count > lock_c) && !fenced)
        fail($sformatf("lock of the access at %0d released before its write committed", lock_c));
      lock_model = 1'b0;
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      lock_wait = 0;
    end else if (lock_req && !lock_model) begin
      if (lock_wait == 0) lock_wait = $urandom_range(1, 8);
      lock_wait--;
      if (lock_wait == 0) begin
        lock_model = 1'b1;
        lock_c = sh_c;
        if (lock_line != line_addr_t'(sh_op.addr >> 6)) fail("lock of another line");
        // a store-conditional decides on the reservation it finds with the lock
        if (sh_active && !sh_replay && sh_op.sub == 2) begin
          sh_log_t e;
          e.old = '0;
          e.wrote = res_model && (res_model_line == line_addr_t'(sh_op.addr >> 6)) &&
                    res_valid && res_shared && (res_line == (sh_op.addr >> 6));
          e.resp = e.wrote ? RespExOkay : RespOkay;
          e.wdata = sh_req.data;
          e.wstrb = sh_req.strb;
          sh_log[sh_c] = e;
          sh_window = 3;
        end
      end
    end
    lock_held <= rst_n && lock_model;
  end

  // shared reservation, as the store buffer keeps it, with clears by other pairs now and then
  bit res_model;
  line_addr_t res_model_line;

  always @(posedge clk) begin
    if (!rst_n) begin
      res_model = 1'b0;
    end else if (res_set) begin
      res_model = 1'b1;
      res_model_line = res_set_line;
    end else if (res_clear) begin
      res_model = 1'b0;
    end
  end

  always @(negedge clk) begin
    if (rst_n && !sh_active && !directed && $urandom_range(0, 199) == 0) res_model = 1'b0;
    sh_res_valid <= rst_n && res_model;
    sh_res_line <= res_model_line;
    if (sh_window > 0) sh_window--;
  end

  // close behind a shared write
  always @(negedge clk) begin
    if (rst_n && close_after && close_after_count != retired + 1'b1) fail("close behind the access at another count");
    if (rst_n && close_after && !after_pending) begin
      after_pending = 1'b1;
      view.boundary <= retired + 1'b1;
    end
  end

  // drain side: device writes
  int dwr_b_due;
  int dwr_b_tag;

  always @(negedge clk) begin
    dwr_ready <= !dwr_stall && ($urandom_range(0, 2) != 0);
    dwr_rsp_valid <= 1'b0;
    if (dwr_b_due > 0 && dwr_b_due <= cycle) begin
      dwr_rsp_valid <= 1'b1;
      dwr_rsp.tag <= trk_t'(dwr_b_tag);
      dwr_rsp.resp <= ($urandom_range(0, 9) == 0) ? RespSlvErr : RespOkay;
      dwr_b_due <= 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && dwr_rsp_valid && dw_wait_b) begin
      dw_wait_b = 1'b0;
      dw_done_seq = dw_issued.seq;
    end
    if (rst_n && dwr_valid && dwr_ready) begin
      if (!dw_started) begin
        if (dw_wait_b) fail("device write issued before the previous write's b");
        if (dw_q.size() == 0) fail("device write issued that was never accepted");
        else begin
          dw_issued = dw_q.pop_front();
          if (dw_issued.epoch >= 0) fail("device write issued before its epoch committed");
          foreach (lines_q[i]) if (lines_q[i] <= -dw_issued.epoch) fail("device write issued before a line of its epoch or earlier was freed");
        end
        dw_beat = 0;
        dw_started = 1'b1;
      end
      if (dwr.addr[AddrW-1:4] != addr_t'(dw_issued.addr >> 4) + addr_t'(dw_beat) && dw_issued.len != 0)
        fail("device write beat address differs");
      if (dwr.data != dw_issued.data[dw_beat] || dwr.strb != dw_issued.strb[dw_beat]) fail("device write data differs");
      if (dwr.last != (dw_beat == dw_issued.len)) fail("device write last differs");
      dw_beat++;
      if (dwr.last) begin
        dw_started = 1'b0;
        dw_wait_b = 1'b1;
        dw_checked++;
        dwr_b_due = int'(cycle) + $urandom_range(2, 20);
        dwr_b_tag = int'(dwr.tag);
      end
    end
  end

  // fwd side: reads of private atomics, with capture reads ahead of them
  fwd_rsp_t fwd_q[$];
  logic [DataW-1:0] amo_old;
  axi_resp_e amo_old_resp;
  bit amo_old_valid;

  // the capture unit answers a core's reads in acceptance order, so the answer of a read that
  // it accepted behind an exclusive read or a returning atomic waits for that access's answer
  bit rd_order_hold;
  bit force_rd;
  int young_fired;

  always @(negedge clk) begin
    bit behind;
    behind = rd_order_hold && fwd_q.size() != 0 && fwd_q[0].young;
    amo_rd_ready <= ($urandom_range(0, 2) != 0);
    cap_rsp_ready <= ($urandom_range(0, 2) != 0) && !behind;
    cap_rd_fire <= 1'b0;
    if (!halt && rst_n && !amo_rd_valid && !cap_rd_hold && fwd_q.size() < 4 &&
        (force_rd || (!directed && $urandom_range(0, 9) == 0))) begin
      cap_rd_fire <= 1'b1;
    end
    rd_rsp_valid <= 1'b0;
    if (!halt && !discard && fwd_q.size() != 0 && fwd_q[0].due <= cycle) begin
      rd_rsp_valid <= 1'b1;
      rd_rsp.data <= fwd_q[0].data;
      rd_rsp.resp <= fwd_q[0].resp;
      rd_rsp.last <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && cap_rd_fire) begin
      fwd_q.push_back('{amo: 1'b0, young: rd_order_hold, data: '0, resp: RespOkay, due: int'(cycle) + $urandom_range(1, 8)});
      if (rd_order_hold) begin
        young_fired++;
        force_rd = 1'b0;
      end
    end
    if (rst_n && amo_rd_valid && amo_rd_ready && sh_active) begin
      if (sh_replay) fail("a logged shared access read again");
      check_issue("shared read");
      if (sh_op.sub == 0 && !lock_held) fail("shared atomic read without the line lock");
    end
    if (rst_n && amo_rd_valid && amo_rd_ready) begin
      axi_resp_e r;
      r = (!directed && $urandom_range(0, 14) == 0) ? RespSlvErr : RespOkay;
      fwd_q.push_back('{amo: 1'b1, young: 1'b0, data: view_beat(longint'(amo_rd.addr)), resp: r, due: int'(cycle) + $urandom_range(1, 8)});
    end
    if (rst_n && rd_rsp_valid && !halt) begin
      if (amo_rsp_take != fwd_q[0].amo) fail("fwd answer steered to the wrong reader");
      if (amo_rsp_take || cap_rsp_ready) begin
        if (fwd_q[0].amo) begin
          amo_old = fwd_q[0].data;
          amo_old_resp = fwd_q[0].resp;
          amo_old_valid = 1'b1;
          if (sh_active && !sh_replay) begin
            sh_log_t e;
            logic [DataW-1:0] nb;
            logic [StrbW-1:0] ns;
            bit w;
            bit ret;
            e.old = amo_old;
            e.resp = (amo_old_resp == RespOkay) ? ((sh_op.sub == 1) ? RespExOkay : RespOkay) : RespSlvErr;
            e.wrote = 1'b0;
            e.wdata = '0;
            e.wstrb = '0;
            if (sh_op.sub == 0) begin
              amo_ref(sh_op.atop, sh_op.size, int'(sh_op.addr & 15), amo_old, sh_req.data, nb, ns, w, ret);
              e.wrote = w && (amo_old_resp == RespOkay);
              e.wdata = nb;
              e.wstrb = ns;
            end
            sh_log[sh_c] = e;
            sh_window = 3;
          end
        end
        void'(fwd_q.pop_front());
      end
    end
  end

  // store buffer side of private atomics
  logic [DataW-1:0] exp_wr_data;
  logic [StrbW-1:0] exp_wr_strb;
  bit exp_wr;
  bit wr_seen;

  always @(negedge clk) amo_wr_ready <= ($urandom_range(0, 3) != 0);

  always @(posedge clk) begin
    if (rst_n && amo_wr_valid && amo_wr_ready && sh_active) begin
      if (amo_wr.strb == '0) begin
        if (!sh_replay && !sh_pre_seen && (sh_op.sub == 2)) check_issue("store-conditional");
        sh_pre_seen = 1'b1;
      end else begin
        if (!lock_held) fail("shared write without the line lock");
        if (!sh_pre_seen) fail("shared write without its allocation");
        if (!sh_log.exists(sh_c) || !sh_log[sh_c].wrote) fail("unexpected shared write");
        else if (((amo_wr.data & expand(amo_wr.strb)) != (sh_log[sh_c].wdata & expand(amo_wr.strb))) ||
                 (amo_wr.strb != sh_log[sh_c].wstrb)) fail("shared write data differs");
        sh_wr_seen = 1'b1;
      end
      if (int'(amo_wr.epoch) != ep_cur) fail("shared write carries another epoch");
      epoch_writes[ep_cur].push_back('{addr: longint'(amo_wr.addr), data: amo_wr.data, strb: amo_wr.strb});
    end else if (rst_n && amo_wr_valid && amo_wr_ready) begin
      if (!io_req_ready) fail("atomic write entered the buffer without the access being accepted");
      if (!exp_wr) fail($sformatf("unexpected atomic write at count %0d kind %0d", retired, prog[retired].kind));
      if (((amo_wr.data & expand(exp_wr_strb)) != (exp_wr_data & expand(exp_wr_strb))) ||
          (amo_wr.strb != exp_wr_strb)) fail($sformatf("atomic write %h/%h, expected %h/%h", amo_wr.data, amo_wr.strb, exp_wr_data, exp_wr_strb));
      if (int'(amo_wr.epoch) != ep_cur) fail("atomic write carries another epoch than its acceptance");
      epoch_writes[ep_cur].push_back('{addr: longint'(amo_wr.addr), data: amo_wr.data, strb: amo_wr.strb});
      wr_seen = 1'b1;
    end
  end

  function automatic logic [DataW-1:0] expand(logic [StrbW-1:0] s);
    logic [DataW-1:0] m;
    for (int b = 0; b < StrbW; b++) m[8*b+:8] = {8{s[b]}};
    return m;
  endfunction

  // responses
  io_rsp_t rsp_q[$];

  bit rsp_hold;

  always @(negedge clk) io_rsp_ready <= !rsp_hold && ($urandom_range(0, 3) != 0);

  // the capture unit drops what arrives during a halt, anything else must answer a current request
  always @(posedge clk) begin
    if (rst_n && io_rsp_valid && io_rsp_ready && !halt) begin
      if (io_rsp.gen != gen) fail("an answer from before the last halt reached the capture unit");
      rsp_q.push_back(io_rsp);
    end
    if (rst_n && err.valid) begin
      if (err.kind == ErrMgrResp) begin
        err_mgr_seen++;
        if (err.pair != Pair || !mgr_err_addr.exists(longint'(err.addr)))
          fail($sformatf("manager error record at 0x%0h names no failed device read", err.addr));
      end
    end
  end

  // waits that give up when a rollback is requested
  io_rsp_t last_rsp;

  task automatic wait_rsp(output io_rsp_t r);
    while (rsp_q.size() == 0 && !rb_request) @(negedge clk);
    if (rb_request) begin
      abort = 1'b1;
      return;
    end
    r = rsp_q.pop_front();
    last_rsp = r;
  endtask

  // the reads accepted behind an answered access may be answered
  function automatic void release_order();
    rd_order_hold = 1'b0;
    foreach (fwd_q[i]) fwd_q[i].young = 1'b0;
  endfunction

  // beats in the hold queue, from the accepted writes not yet issued and the one issuing
  function automatic int hold_beats();
    int n;
    n = dw_started ? dw_issued.len + 1 - dw_beat : 0;
    foreach (dw_q[i]) n += dw_q[i].len + 1;
    return n;
  endfunction

  // a device write without room waits, and closes in front only while the open epoch holds writes
  function automatic void hold_expect(input io_req_t req, output bit full, output bit close, output int youngest);
    bit open;
    full = (req.kind == IoDevWrite) && !dw_mid && (hold_beats() + req.len + 1 > IoHoldBeats);
    open = 1'b0;
    youngest = 2;
    foreach (dw_q[i]) begin
      if (dw_q[i].epoch == ep_cur) open = 1'b1;
      else if (dw_q[i].epoch >= 0) youngest = 1;
    end
    close = full && open && !halt;
    if (open) youngest = 0;
  endfunction

  task automatic present(input io_req_t req);
    bit full;
    bit close;
    int youngest;
    io_req = req;
    io_req.gen = gen;
    io_req.epoch = epoch_t'(ep_cur);
    io_req_valid = 1'b1;
    forever begin
      hold_expect(io_req, full, close, youngest);
      @(posedge clk);
      if (close_front != close)
        fail($sformatf("close in front %0d at a device write, expected %0d with %0d beats held", close_front, close, hold_beats()));
      if (io_req_ready) begin
        if (full) fail("device write accepted without room in the hold queue");
        break;
      end
      if (full) begin
        if (youngest == 0) full_open++;
        else if (youngest == 1) full_closed++;
        else full_committed++;
      end
      @(negedge clk);
      // a device write that finds the hold queue full closes the epoch in front of it
      if (close_front && retired != start_cur && closed_q.size() == 0) begin
        full_closes++;
        close_epoch();
      end
      io_req.epoch = epoch_t'(ep_cur);
    end
    @(negedge clk);
    io_req_valid = 1'b0;
    pend_left = $urandom_range(0, 12);
  endtask

  // one instruction of the program
  task automatic run_op(int c);
    op_t op;
    io_req_t req;
    io_rsp_t r;
    op = prog[c];
    req = '0;
    req.id = core_id_t'(c);
    req.addr = addr_t'(op.addr);
    req.len = 8'(op.len);
    req.size = 3'(op.size);
    req.burst = op.wrap ? BurstWrap : BurstIncr;
    req.last = 1'b1;
    case (op.kind)
      OpNop: ;
      OpStore: begin
        // an ordinary store after a device write of this epoch closes in front of it
        if (store_close != (last_dw_epoch == ep_cur)) fail("store close differs from the epoch's device writes");
        if (store_close && retired != start_cur) close_epoch();
        if (abort) return;
        store = 1'b1;
        store_epoch = epoch_t'(ep_cur);
        if (!epoch_lines.exists(ep_cur)) epoch_lines[ep_cur] = 0;
        epoch_lines[ep_cur]++;
        if (dw_q.size() != 0 || dw_started || dw_wait_b) begin
          int youngest;
          youngest = 0;
          foreach (dw_q[i]) if (dw_q[i].epoch != ep_cur && dw_q[i].seq > youngest) youngest = dw_q[i].seq;
          if ((dw_started || dw_wait_b) && dw_issued.seq > youngest) youngest = dw_issued.seq;
          if (!defer_need.exists(ep_cur) || defer_need[ep_cur] < youngest) begin
            bit same;
            same = 0;
            foreach (dw_q[i]) if (dw_q[i].epoch == ep_cur) same = 1;
            if (!same && youngest > 0) defer_need[ep_cur] = youngest;
          end
        end
        @(negedge clk);
        store = 1'b0;
      end
      OpDevWrite: begin
        dw_t w;
        w.epoch = ep_cur;
        w.addr = op.addr;
        w.len = op.len;
        for (int b = 0; b <= op.len; b++) begin
          io_req_t beat;
          beat = req;
          beat.kind = IoDevWrite;
          beat.data = op.wdata[b];
          beat.strb = (op.len == 0) ? StrbW'(((1 << (1 << op.size)) - 1) << (op.addr & 15)) : '1;
          beat.last = (b == op.len);
          if (b > 0) beat.addr = addr_t'(((op.addr >> 4) + b) << 4);
          w.data[b] = beat.data;
          w.strb[b] = beat.strb;
          dw_mid = (b > 0);
          present(beat);
          w.epoch = ep_cur;
        end
        dw_mid = 1'b0;
        dw_seq++;
        w.seq = dw_seq;
        last_dw_epoch = ep_cur;
        dw_q.push_back(w);
        wait_rsp(r);
        if (abort) return;
        if (!r.is_b || r.resp != RespOkay || r.id != req.id) fail("device write not answered okay at acceptance");
      end
      OpDevRead: begin
        if (retired != start_cur) close_epoch();
        if (abort) return;
        req.kind = IoDevRead;
        head_count = c;
        head_active = 1'b1;
        present(req);
        for (int b = 0; b <= op.len; b++) begin
          wait_rsp(r);
          if (abort) return;
          if (r.is_b || r.id != req.id) fail("device read answer of the wrong kind");
          else if (!log_data.exists(c)) fail($sformatf("device read at %0d answered without an issue", c));
          else if (r.data != log_data[c][b] || r.resp != log_resp[c][b]) fail($sformatf("device read at %0d beat %0d: %h/%0d, logged %h/%0d", c, b, r.data, r.resp, log_data[c][b], log_resp[c][b]));
          if (r.last != (b == op.len)) fail("device read last flag");
        end
        if (issued_at.exists(c) && issued_at[c] > 1) replays_hit++;
        issued_at[c] = 2;
        head_active = 1'b0;
      end
      OpAmo, OpLr, OpSc, OpShared: begin
        logic [DataW-1:0] nb;
        logic [StrbW-1:0] ns;
        bit w;
        bit ret;
        int off;
        off = int'(op.addr & 15);
        req.kind = (op.kind == OpAmo) ? IoAtomPriv : (op.kind == OpLr) ? IoExclRead :
                   (op.kind == OpSc) ? IoExclWrite : IoAtomShared;
        req.atop = (op.kind == OpAmo || op.kind == OpShared) ? op.atop : '0;
        req.shared = (op.kind == OpShared);
        req.data = op.wdata[0];
        req.strb = StrbW'(((1 << (1 << op.size)) - 1) << off);
        if (op.kind == OpShared) begin
          if (retired != start_cur) close_epoch();
          if (abort) return;
          req.kind = (op.sub == 0) ? IoAtomShared : (op.sub == 1) ? IoExclRead : IoExclWrite;
          if (op.sub != 0) req.atop = '0;
          sh_c = c;
          sh_op = op;
          sh_req = req;
          sh_replay = sh_log.exists(c);
          sh_wr_seen = 1'b0;
          sh_pre_seen = 1'b0;
          sh_active = 1'b1;
        end
        // a compare finds its value half the time
        if (op.kind == OpAmo && op.atop == 6'b110001 && $urandom_range(0, 1) == 0) begin
          logic [DataW-1:0] cur;
          int n;
          cur = view_beat(op.addr);
          n = 1 << (op.size - 1);
          for (int b = 0; b < n; b++) req.data[8*(off+b)+:8] = cur[8*(off+b)+:8];
        end
        exp_wr = 1'b0;
        wr_seen = 1'b0;
        amo_old_valid = 1'b0;
        if (op.kind == OpSc) begin
          exp_wr = res_valid && !res_shared && (res_line == (op.addr >> 6));
          exp_wr_data = req.data;
          exp_wr_strb = req.strb;
        end
        if (op.kind == OpAmo) begin
          // the expected write is known once the old value is read
          fork
            begin
              while (!amo_old_valid && !abort) @(negedge clk);
              if (amo_old_valid) begin
                amo_ref(op.atop, op.size, off, amo_old, req.data, nb, ns, w, ret);
                exp_wr = w && (amo_old_resp == RespOkay);
                exp_wr_data = nb;
                exp_wr_strb = ns;
              end
            end
          join_none
        end
        present(req);
        if (op.kind == OpShared) amo_ref(op.atop, op.size, off, '0, req.data, nb, ns, w, ret);
        if (op.kind == OpLr || (op.kind == OpShared && (op.sub == 1 || (op.sub == 0 && ret)))) begin
          rd_order_hold = 1'b1;
        end
        if (op.kind == OpAmo) begin
          if (!amo_old_valid) fail("atomic accepted before its read returned");
          amo_ref(op.atop, op.size, off, amo_old, req.data, nb, ns, w, ret);
          if (ret) begin
            wait_rsp(r);
            if (abort) return;
            if (r.is_b || r.data != amo_old || r.resp != ((amo_old_resp == RespOkay) ? RespOkay : RespSlvErr)) fail("atomic old value on r differs");
          end
          wait_rsp(r);
          if (abort) return;
          if (!r.is_b || r.resp != ((amo_old_resp == RespOkay) ? RespOkay : RespSlvErr)) fail($sformatf("atomic b differs: is_b %0d resp %0d id %0d, count %0d", r.is_b, r.resp, r.id, c));
          if (wr_seen != exp_wr) fail($sformatf("atomic write seen %0d, expected %0d", wr_seen, exp_wr));
          amo_done++;
        end else if (op.kind == OpLr) begin
          wait_rsp(r);
          if (abort) return;
          release_order();
          if (r.is_b || !amo_old_valid || r.data != amo_old) fail("load-reserved data differs");
          res_valid = 1'b0;
          if (amo_old_resp == RespOkay) begin
            if (r.resp != RespExOkay) fail("load-reserved not exokay");
            res_valid = 1'b1;
            res_shared = 1'b0;
            res_line = op.addr >> 6;
          end else if (r.resp != RespSlvErr) fail("load-reserved error lost");
        end else if (op.kind == OpSc) begin
          wait_rsp(r);
          if (abort) return;
          if (!r.is_b || r.resp != (exp_wr ? RespExOkay : RespOkay)) fail("store-conditional outcome differs");
          if (wr_seen != exp_wr) fail("store-conditional write differs");
          res_valid = 1'b0;
        end else begin
          sh_log_t e;
          if (op.sub == 1 || (op.sub == 0 && ret)) begin
            wait_rsp(r);
            if (abort) return;
            release_order();
            if (!sh_log.exists(c)) fail("shared access answered without a result");
            else begin
              e = sh_log[c];
              if (r.is_b || r.data != e.old || r.resp != e.resp) fail($sformatf("shared access at %0d r %h/%0d, logged %h/%0d", c, r.data, r.resp, e.old, e.resp));
            end
          end
          if (op.sub != 1) begin
            wait_rsp(r);
            if (abort) return;
            if (!sh_log.exists(c)) fail("shared access answered without a result");
            else begin
              e = sh_log[c];
              if (!r.is_b || r.resp != e.resp) fail($sformatf("shared access at %0d b %0d, logged %0d", c, r.resp, e.resp));
            end
          end
          if (sh_log.exists(c)) begin
            e = sh_log[c];
            if (sh_wr_seen != e.wrote) fail($sformatf("shared write at %0d seen %0d, expected %0d", c, sh_wr_seen, e.wrote));
            if (after_pending != e.wrote) fail("close behind the shared write differs");
            if (op.sub == 1 && e.resp == RespExOkay && !sh_replay && !res_model) fail($sformatf("load-reserved at %0d set no reservation", c));
            // a replayed load-reserved takes its logged data and sets no reservation
            if (op.sub != 0) res_valid = 1'b0;
            if (op.sub == 1 && e.resp == RespExOkay && !sh_replay) begin
              res_valid = 1'b1;
              res_shared = 1'b1;
              res_line = op.addr >> 6;
            end
          end
          if (sh_replay) shared_replays++;
          shared_done++;
          sh_active = 1'b0;
        end
        exp_wr = 1'b0;
      end
      default: ;
    endcase
  endtask

  // rollback: halt, drop every uncommitted epoch, restart at the committed count
  task automatic rollback();
    // a shared result read in the last cycles is logged before the halt comes
    @(negedge clk);
    while (sh_window > 0) @(negedge clk);
    halt = 1'b1;
    discard = 1'b1;
    view.running = 1'b0;
    io_req_valid = 1'b0;
    gen = !gen;
    @(negedge clk);
    discard = 1'b0;
    closed_q.delete();
    closed_end.delete();
    foreach (epoch_writes[e]) epoch_writes.delete(e);
    epoch_lines.delete();
    defer_need.delete();
    begin
      dw_t keep[$];
      foreach (dw_q[i]) if (dw_q[i].epoch < 0) keep.push_back(dw_q[i]);
      dw_q = keep;
    end
    res_valid = 1'b0;
    after_pending = 1'b0;
    sh_active = 1'b0;
    view.boundary = '1;
    fwd_q.delete();
    release_order();
    rsp_q.delete();
    rb_issue_ok = head_active && !issued_at.exists(head_count);
    head_active = 1'b0;
    repeat ($urandom_range(4, 30)) @(negedge clk);
    rsp_q.delete();
    retired = commit_count;
    ep_cur = ep4(last_commit_epoch + 1);
    start_cur = retired;
    epoch_main = epoch_t'(ep_cur);
    halt = 1'b0;
    last_dw_epoch = -1;
    view.running = 1'b1;
    view.restart = 1'b1;
    @(negedge clk);
    view.restart = 1'b0;
    rollbacks++;
    abort = 1'b0;
    rb_request = 1'b0;
  endtask

  // upsets arrive at random
  always @(negedge clk) begin
    if (rst_n && !halt && !inj_phase && !rb_request && $urandom_range(0, 599) == 0) rb_request <= 1'b1;
  end

  // a replay that reaches a logged access must get the logged data without a new issue
  always @(posedge clk) begin
    if (rst_n && ird_valid && ird_ready && issued_at.exists(head_count) && issued_at[head_count] == 2)
      fail("a logged access was issued again");
  end

  task automatic reset_model();
    closed_q.delete();
    closed_end.delete();
    foreach (epoch_writes[e]) epoch_writes.delete(e);
    epoch_lines.delete();
    defer_need.delete();
    dw_q.delete();
    lines_q.delete();
    fwd_q.delete();
    release_order();
    ird_q.delete();
    rsp_q.delete();
    log_data.delete();
    log_resp.delete();
    issued_at.delete();
    mem_committed.delete();
    ep_cur = 1;
    start_cur = 0;
    last_commit_epoch = 0;
    commit_count = 0;
    retired = '0;
    epoch_main = epoch_t'(1);
    dw_wait_b = 1'b0;
    dw_started = 1'b0;
    dw_mid = 1'b0;
    dwr_b_due = 0;
    dw_done_seq = dw_seq;
    res_valid = 1'b0;
    head_active = 1'b0;
    abort = 1'b0;
    rb_request = 1'b0;
    gen = 1'b0;
    halt = 1'b0;
    discard = 1'b0;
    view = '0;
    view.running = 1'b1;
    last_dw_epoch = -1;
    boot_commit = 1'b1;
    sh_log.delete();
    sh_active = 1'b0;
    after_pending = 1'b0;
    sh_window = 0;
    view.boundary = '1;
  endtask

  // run the program from the current count to its end
  task automatic run_prog(int upto);
    while (int'(retired) < upto) begin
      int c;
      c = int'(retired);
      if (rb_request) begin
        abort = 1'b1;
        rollback();
        continue;
      end
      // a budget close now and then
      if ($urandom_range(0, 9) == 0 && retired != start_cur && closed_q.size() == 0) close_epoch();
      @(negedge clk);
      run_op(c);
      if (abort) begin
        rollback();
        continue;
      end
      retire_op();
    end
  endtask

  // an access that wrote under a line lock ends its epoch right behind itself
  task automatic retire_op();
    retired = retired + 1'b1;
    if (after_pending) begin
      close_epoch();
      after_pending = 1'b0;
      view.boundary = '1;
    end
  endtask

  // directed cases, run with no upsets, manager errors or reservation losses to other pairs

  task automatic step(int c);
    @(negedge clk);
    run_op(c);
    if (abort) rollback();
    else retire_op();
  endtask

  // device reads with WRAP bursts at an offset inside the wrap window
  task automatic case_wrap_read();
    int c;
    quiet_epoch();
    c = int'(retired);
    prog[c] = '{kind: OpDevRead, addr: DevBase + 64'h250, len: 1, size: 4, wrap: 1'b1, default: '0};
    prog[c+1] = '{kind: OpDevRead, addr: DevBase + 64'h2b0, len: 3, size: 4, wrap: 1'b1, default: '0};
    for (int k = 0; k < 2; k++) begin
      int issued;
      issued = dr_checked;
      step(c + k);
      if (dr_checked == issued) fail($sformatf("wrap read at %0d was not issued", c + k));
      else if (last_ird.burst != BurstWrap) fail($sformatf("wrap read at %0d issued with burst %0d", c + k, last_ird.burst));
    end
  endtask

  // a shared load-reserved held for the commit in front, with a read accepted behind it
  task automatic case_read_behind_lr();
    int c;
    bit done;
    int rb;
    quiet_epoch();
    c = int'(retired);
    prog[c] = '{kind: OpNop, default: '0};
    prog[c+1] = '{kind: OpShared, sub: 1, size: 3, addr: SharedBase + 64'h88, default: '0};
    step(c);
    rb = rollbacks;
    commit_hold = 1'b1;
    young_fired = 0;
    force_rd = 1'b1;
    done = 1'b0;
    fork
      begin
        repeat (40) @(negedge clk);
        commit_hold = 1'b0;
        for (int k = 0; k < 3000 && !done; k++) @(negedge clk);
        if (!done) begin
          fail("shared load-reserved with a read behind it was never answered");
          rb_request = 1'b1;
        end
      end
    join_none
    step(c + 1);
    done = 1'b1;
    force_rd = 1'b0;
    if (rollbacks == rb) begin
      if (last_rsp.is_b || last_rsp.resp != RespExOkay) fail("shared load-reserved not answered exokay");
      if (young_fired == 0) fail("no read was accepted behind the shared load-reserved");
      for (int k = 0; k < 100 && fwd_q.size() != 0; k++) @(negedge clk);
      if (fwd_q.size() != 0) fail("the read behind the shared load-reserved was never answered");
    end
    wait fork;
  endtask

  typedef struct {
    op_e             kind;
    int              sub;
    longint unsigned addr;
    int              expect_ok;
  } excl_t;

  // exclusives of both region kinds: the pair holds one reservation, which every load-reserved
  // replaces and every store-conditional and rollback clears
  task automatic case_one_reservation();
    localparam longint unsigned SharedX = SharedBase + 64'h100;
    localparam longint unsigned SharedY = SharedBase + 64'h140;
    localparam longint unsigned PrivX = PrivBase + 64'h200;
    localparam longint unsigned PrivY = PrivBase + 64'h240;
    excl_t seq[$];
    int rb;
    // store-conditionals expect 1 (succeeds) or 0 (fails), others -1
    seq = '{
        '{OpShared, 1, SharedX, -1}, '{OpLr, 0, PrivY, -1}, '{OpShared, 2, SharedX, 0},
        '{OpLr, 0, PrivX, -1}, '{OpShared, 1, SharedY, -1}, '{OpSc, 0, PrivX, 0},
        '{OpShared, 1, SharedX, -1}, '{OpSc, 0, PrivY, 0}, '{OpShared, 2, SharedX, 0},
        '{OpLr, 0, PrivX, -1}, '{OpShared, 2, SharedY, 0}, '{OpSc, 0, PrivX, 0},
        '{OpShared, 1, SharedX, -1}, '{OpShared, 2, SharedX, 1},
        '{OpLr, 0, PrivX, -1}, '{OpSc, 0, PrivX, 1}
    };
    quiet_epoch();
    rb = rollbacks;
    foreach (seq[i]) begin
      int c;
      bit wrote;
      c = int'(retired);
      prog[c] = '{kind: seq[i].kind, sub: seq[i].sub, addr: seq[i].addr, size: 3, default: '0};
      for (int b = 0; b < 4; b++) prog[c].wdata[b] = {$urandom, $urandom, $urandom, $urandom};
      step(c);
      if (rollbacks != rb) begin
        fail("exclusive sequence interrupted by a rollback");
        break;
      end
      wrote = (seq[i].kind == OpSc) ? wr_seen : sh_wr_seen;
      if (seq[i].expect_ok >= 0 &&
          (!last_rsp.is_b || last_rsp.resp != (seq[i].expect_ok ? RespExOkay : RespOkay) ||
           wrote != seq[i].expect_ok))
        fail($sformatf("store-conditional %0d at %0d answered %0d and %0s, expected %0s", i, c,
                       last_rsp.resp, wrote ? "wrote" : "wrote nothing",
                       seq[i].expect_ok ? "exokay with a write" : "okay and no write"));
    end

    // a rollback clears a shared reservation whose load-reserved has committed
    begin
      int c;
      c = int'(retired);
      prog[c] = '{kind: OpShared, sub: 1, addr: SharedX, size: 3, default: '0};
      step(c);
      close_epoch();
      while (closed_q.size() != 0) @(negedge clk);
      rb_request = 1'b1;
      abort = 1'b1;
      rollback();
      c = int'(retired);
      prog[c] = '{kind: OpShared, sub: 2, addr: SharedX, size: 3, default: '0};
      step(c);
      if (!last_rsp.is_b || last_rsp.resp != RespOkay || sh_wr_seen)
        fail("store-conditional after a rollback succeeded on the reservation from before it");
    end
  endtask

  // all outputs low in reset
  always @(posedge clk) begin
    if (!rst_n && (io_req_ready || io_rsp_valid || dwr_valid || ird_valid || amo_rd_valid || amo_wr_valid))
      fail("an output is active in reset");
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_io: seed %0d", seed);
    errors = 0;
    cycle = 0;
    dw_seq = 0;
    ird_serial = 0;
    ird_slow = 0;
    rsp_hold = 1'b0;
    inj_phase = 1'b0;
    inj = '0;
    fenced = 1'b0;
    cmp = '0;
    pend_left = 0;
    fw = '0;
    fw[0] = '{base: 28'(PrivBase >> RegionGranW), limit: 28'((PrivBase + 64'hfff) >> RegionGranW), allow: '1, en: 1'b1, device: 1'b0, shared: 1'b0};
    fw[1] = '{base: 28'(SharedBase >> RegionGranW), limit: 28'((SharedBase + 64'hfff) >> RegionGranW), allow: '1, en: 1'b1, device: 1'b0, shared: 1'b1};
    fw[2] = '{base: 28'(DevBase >> RegionGranW), limit: 28'((DevBase + 64'hfff) >> RegionGranW), allow: '1, en: 1'b1, device: 1'b1, shared: 1'b0};
    make_prog();
    reset_model();
    idle_inputs();
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    directed = 1'b1;
    case_wrap_read();
    case_read_behind_lr();
    case_one_reservation();
    directed = 1'b0;
    inj_phase = 1'b0;

    // random program with upsets, backpressure and manager errors
    dwr_stall = 1'b0;
    run_prog(ProgLen / 2 - 12);

    // a run of four-beat device writes against a stalled manager port fills the hold queue
    begin
      int c0;
      c0 = int'(retired);
      for (int k = 0; k < 12; k++) begin
        prog[c0+k].kind = OpDevWrite;
        prog[c0+k].len = 3;
        prog[c0+k].addr = DevBase + 64'(k) * 64;
      end
      dwr_stall = 1'b1;
      fork
        begin
          repeat (400) @(negedge clk);
          dwr_stall = 1'b0;
        end
      join_none
      run_prog(c0 + 12);
      dwr_stall = 1'b0;
      if (full_closes == 0) fail("the hold queue never filled");
    end

    // full queue of the open epoch, then of a closed and of a committed one
    begin
      int c0;
      int seen[3];
      // the stall timer of the fill above would otherwise end the stall below early
      wait fork;
      quiet_epoch();
      c0 = int'(retired);
      for (int k = 0; k < 5; k++) begin
        prog[c0+k].kind = OpDevWrite;
        prog[c0+k].len = 3;
        prog[c0+k].addr = DevBase + 64'(k) * 64;
      end
      dwr_stall = 1'b1;
      commit_hold = 1'b1;
      for (int k = 0; k < 4; k++) begin
        @(negedge clk);
        run_op(c0 + k);
        retire_op();
      end
      if (hold_beats() != IoHoldBeats || closed_q.size() != 0) fail("four writes of the open epoch did not fill the hold queue");
      seen = '{full_open, full_closed, full_committed};
      fork
        begin
          repeat (20) begin
            if (closed_q.size() == 0) @(negedge clk);
          end
          if (closed_q.size() == 0) begin
            fail("no close in front of a write at a queue full of the open epoch");
            close_epoch();
          end
          repeat (30) @(negedge clk);
          commit_hold = 1'b0;
          while (closed_q.size() != 0) @(negedge clk);
          repeat (30) @(negedge clk);
          dwr_stall = 1'b0;
        end
      join_none
      @(negedge clk);
      run_op(c0 + 4);
      retire_op();
      wait fork;
      if (full_open == seen[0] || full_closed < seen[1] + 20 || full_committed < seen[2] + 20)
        fail($sformatf("full queue waits %0d open, %0d closed, %0d committed", full_open - seen[0], full_closed - seen[1], full_committed - seen[2]));
      inj_phase = 1'b0;
    end

    // reset in the middle of device traffic, then a device read in the first cycle after it
    begin
      int c;
      c = int'(retired);
      while (prog[c].kind != OpDevWrite && c < ProgLen - 1) begin
        @(negedge clk);
        run_op(c);
        if (abort) rollback();
        else retire_op();
        c = int'(retired);
      end
      fork
        begin
          @(negedge clk);
          run_op(c);
        end
        begin
          repeat ($urandom_range(1, 6)) @(negedge clk);
        end
      join_any
      disable fork;
      rst_n = 1'b0;
      inj_phase = 1'b1;
      idle_inputs();
      repeat (3) @(negedge clk);
      reset_model();
      make_prog();
      prog[0].kind = OpDevRead;
      prog[0].len = 0;
      prog[0].size = 4;
      prog[0].addr = DevBase;
      rst_n = 1'b1;
      // the request is presented in the first cycle after reset and taken in it
      io_req = '0;
      io_req.kind = IoDevRead;
      io_req.addr = addr_t'(DevBase);
      io_req.size = 3'd4;
      io_req.burst = BurstIncr;
      io_req.last = 1'b1;
      io_req.epoch = epoch_t'(ep_cur);
      io_req_valid = 1'b1;
      @(posedge clk);
      if (!io_req_ready) fail("no acceptance in the first cycle after reset");
      @(negedge clk);
      io_req_valid = 1'b0;
      head_count = 0;
      head_active = 1'b1;
      begin
        io_rsp_t r;
        wait_rsp(r);
        if (!abort && (r.is_b || r.data != log_data[0][0])) fail("device read after reset answered wrongly");
        abort = 1'b0;
        rb_request = 1'b0;
      end
      head_active = 1'b0;
      inj_phase = 1'b0;
      retired = 1;
      run_prog(ProgLen / 2);
    end

    // answers queued across two halts, then a device read slower than two rollbacks, a fence and
    // its clear: neither may answer a later request
    begin
      int c;
      io_rsp_t r;
      io_req_t req;
      quiet_epoch();

      // both beats wait in the response queue while the pair halts twice
      c = int'(retired);
      prog[c].kind = OpDevRead;
      prog[c].len = 1;
      prog[c].size = 4;
      prog[c].addr = DevBase + 64'h100;
      req = '0;
      req.kind = IoDevRead;
      req.id = core_id_t'(c);
      req.addr = addr_t'(prog[c].addr);
      req.len = 8'd1;
      req.size = 3'd4;
      req.burst = BurstIncr;
      req.last = 1'b1;
      rsp_hold = 1'b1;
      head_count = c;
      head_active = 1'b1;
      present(req);
      repeat (60) @(negedge clk);
      if (!log_data.exists(c)) fail("device read with a held response port was not issued");
      rb_request = 1'b1;
      abort = 1'b1;
      rollback();
      rb_request = 1'b1;
      abort = 1'b1;
      rollback();
      rsp_hold = 1'b0;
      repeat (20) @(negedge clk);
      if (rsp_q.size() != 0) fail("an answer queued before two halts reached the core after them");
      rsp_q.delete();

      // the replay takes the logged beats
      head_count = c;
      head_active = 1'b1;
      present(req);
      for (int b = 0; b < 2; b++) begin
        wait_rsp(r);
        if (abort) break;
        if (r.is_b || r.data != log_data[c][b]) fail($sformatf("replay of the read at %0d beat %0d answered wrongly", c, b));
      end
      head_active = 1'b0;
      retire_op();

      // the slow read is issued, replayed twice while its data is out, then the pair is fenced
      close_epoch();
      while (closed_q.size() != 0) @(negedge clk);
      c = int'(retired);
      prog[c].kind = OpDevRead;
      prog[c].len = 0;
      prog[c].size = 4;
      prog[c].addr = DevBase + 64'h140;
      req.id = core_id_t'(c);
      req.addr = addr_t'(prog[c].addr);
      req.len = 8'd0;
      ird_slow = 1500;
      head_count = c;
      head_active = 1'b1;
      present(req);
      while (!issued_at.exists(c)) @(negedge clk);
      ird_slow = 0;
      for (int k = 0; k < 2; k++) begin
        rb_request = 1'b1;
        abort = 1'b1;
        rollback();
        if (int'(retired) != c) fail("rollback did not return to the slow read");
        head_count = c;
        head_active = 1'b1;
        present(req);
        repeat (40) @(negedge clk);
        if (rsp_q.size() != 0) fail("the slow read was answered before its data");
      end
      @(negedge clk);
      halt = 1'b1;
      discard = 1'b1;
      fenced = 1'b1;
      view.running = 1'b0;
      io_req_valid = 1'b0;
      gen = !gen;
      @(negedge clk);
      discard = 1'b0;
      head_active = 1'b0;
      fwd_q.delete();
      release_order();
      foreach (epoch_writes[e]) epoch_writes.delete(e);
      epoch_lines.delete();
      defer_need.delete();
      sh_active = 1'b0;
      after_pending = 1'b0;
      repeat (40) @(negedge clk);

      // fence clear: the pair starts as after reset and reads again at count 0
      begin
        logic [3:0][DataW-1:0] slow_data;
        bit slow_seen;
        closed_q.delete();
        closed_end.delete();
        lines_q.delete();
        rsp_q.delete();
        foreach (log_data[k]) if (k != c) log_data.delete(k);
        issued_at.delete();
        ep_cur = 1;
        start_cur = 0;
        last_commit_epoch = 0;
        commit_count = 0;
        retired = '0;
        epoch_main = epoch_t'(1);
        last_dw_epoch = -1;
        res_valid = 1'b0;
        view.boundary = '1;
        fenced = 1'b0;
        halt = 1'b0;
        boot_commit = 1'b1;
        view.running = 1'b1;
        view.restart = 1'b1;
        @(negedge clk);
        view.restart = 1'b0;
        abort = 1'b0;
        rb_request = 1'b0;
        prog[0].kind = OpDevRead;
        prog[0].len = 0;
        prog[0].size = 4;
        prog[0].addr = DevBase + 64'h180;
        slow_seen = log_data.exists(c);
        @(negedge clk);
        run_op(0);
        if (slow_seen) fail("the slow read returned before the fence was cleared");
        if (!log_data.exists(c)) fail("the new read was answered before the slow read's data arrived");
        retire_op();
        repeat (20) @(negedge clk);
        if (rsp_q.size() != 0) fail("an answer with no request waiting");
      end
      inj_phase = 1'b0;
    end

    // log ecc: a corrected bit, then an uncorrectable one that fences the pair
    inj_phase = 1'b1;
    repeat (50) @(negedge clk);
    for (int k = 0; k < 2; k++) begin
      int c;
      io_rsp_t r;
      bit got_fatal;
      bit got_evt;
      c = int'(retired);
      prog[c].kind = OpDevRead;
      prog[c].len = 0;
      prog[c].size = 4;
      prog[c].addr = DevBase + 64'h40;
      inj = '{arm: 1'b1, target: InjIoLog, pair: Pair, core: 1'b0, double_bit: (k == 1), bit_pos: 7'($urandom_range(0, 71))};
      got_fatal = 1'b0;
      got_evt = 1'b0;
      fork
        begin
          forever begin
            @(posedge clk);
            if (fatal) got_fatal = 1'b1;
            if (err.valid && err.kind == ErrIoLogEcc && err.corrected == (k == 0)) got_evt = 1'b1;
          end
        end
      join_none
      if (k == 0) begin
        @(negedge clk);
        run_op(c);
        retire_op();
      end else begin
        if (retired != start_cur) close_epoch();
        head_count = c;
        head_active = 1'b1;
        io_req = '0;
        io_req.kind = IoDevRead;
        io_req.addr = addr_t'(DevBase + 64'h40);
        io_req.size = 3'd4;
        io_req.burst = BurstIncr;
        io_req.last = 1'b1;
        io_req.id = core_id_t'(c);
        present(io_req);
        repeat (400) @(negedge clk);
        if (rsp_q.size() != 0) fail("a read answered from an uncorrectable log entry");
      end
      inj = '0;
      repeat (5) @(negedge clk);
      disable fork;
      if (!got_evt) fail($sformatf("no i/o log ecc record for the %s error", k == 0 ? "corrected" : "uncorrectable"));
      if (got_fatal != (k == 1)) fail("fatal flag differs from the error class");
    end

    if (err_mgr_seen == 0) fail("no manager error record seen");
    if (dr_checked == 0 || dw_checked == 0 || amo_done == 0) fail("some access kind never ran");
    if (shared_done == 0) fail("no shared access ran");
    $display("tb_io: %0d device reads, %0d device writes, %0d atomics, %0d shared (%0d replayed), %0d rollbacks, %0d manager error records, %0d closes at a full hold queue, %0d/%0d/%0d cycles waiting on the open/closed/committed epoch",
             dr_checked, dw_checked, amo_done, shared_done, shared_replays, rollbacks, err_mgr_seen, full_closes, full_open, full_closed, full_committed);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

  initial begin
    #(2 * MaxCycles);
    $fatal(1, "TEST FAILED: watchdog at %0d cycles, count %0d", MaxCycles, retired);
  end

endmodule
