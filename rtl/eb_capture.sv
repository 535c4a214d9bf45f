`include "eb_assert.svh"

module eb_capture
  import eb_pkg::*;
#(
    parameter pair_t Pair    = '0,
    parameter bit    Checker = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    // reset of the aw and ar ready registers, released a cycle before rst_ni so that they accept
    // in the first cycle after the release
    input logic early_rst_ni,

    // core port
    input  core_req_t axi_req_i,
    output core_rsp_t axi_rsp_o,

    // configuration
    input fw_table_t fw_i,
    input domain_t   domain_i,

    // epoch state of this core
    input  epoch_t epoch_i,
    input  logic   retire_ok_i,
    input  logic   retire_any_i,
    input  logic   retire_ok_next_i,
    input  logic   retire_any_next_i,
    input  logic   halt_i,
    input  logic   halt_next_i,
    input  logic   fence_clear_i,
    input  logic   fence_clear_next_i,
    input  logic   front_clear_i,
    input  logic   store_close_i,
    output logic   idle_o,
    output logic   read_behind_o,

    // close requests
    output logic close_front_o,
    output logic close_margin_o,

    // main writes into the store buffer
    output logic       sb_head_valid_o,
    output sb_head_t   sb_head_o,
    output logic       sb_perm_o,
    output logic       sb_wait_o,
    output logic       sb_wr_valid_o,
    output sb_wr_t     sb_wr_o,
    input  logic       sb_wr_ready_i,
    input  line_addr_t sb_wr_line_i,
    input  epoch_t     sb_wr_epoch_i,

    // requests towards compare
    output logic    cmp_wr_valid_o,
    output cmp_wr_t cmp_wr_o,
    input  logic    cmp_wr_ready_i,
    output logic    cmp_rd_valid_o,
    output cmp_rd_t cmp_rd_o,
    input  logic    cmp_rd_ready_i,

    // main responses copied for the checker
    output logic    repl_r_valid_o,
    output repl_r_t repl_r_o,
    output logic    repl_b_valid_o,
    output repl_b_t repl_b_o,

    // checker responses from compare
    input  logic    chk_r_valid_i,
    input  core_r_t chk_r_i,
    output logic    chk_r_ready_o,
    input  logic    chk_b_valid_i,
    input  core_b_t chk_b_i,
    output logic    chk_b_ready_o,

    // main cacheable reads
    output logic    fwd_req_valid_o,
    output rd_req_t fwd_req_o,
    input  logic    fwd_req_ready_i,
    input  logic    fwd_rsp_valid_i,
    input  rd_rsp_t fwd_rsp_i,
    output logic    fwd_rsp_ready_o,

    // main device accesses and atomics
    output logic    io_req_valid_o,
    output io_req_t io_req_o,
    input  logic    io_req_ready_i,
    input  logic    io_rsp_valid_i,
    input  io_rsp_t io_rsp_i,
    output logic    io_rsp_ready_o,

    // decode and firewall errors
    output err_evt_t err_o
);

  localparam int unsigned RdEntries = 8;
  localparam int unsigned WrEntries = 8;
  localparam int unsigned BeatW = 9;

  typedef struct packed {
    core_aw_t   aw;
    req_class_e cls;
    err_kind_e  err;
    axi_resp_e  resp;
  } aw_entry_t;

  typedef struct packed {
    core_ar_t   ar;
    req_class_e cls;
    err_kind_e  err;
    axi_resp_e  resp;
  } ar_entry_t;

  // halt edge and response generation
  logic halt_q;
  logic gen_q;
  seq_t rd_seq_q;
  seq_t wr_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q <= 1'b0;
      gen_q  <= 1'b0;
    end else begin
      halt_q <= halt_i;
      if (halt_i && !halt_q) begin
        gen_q <= !gen_q;
      end
    end
  end

  // error events, a second one in the same cycle waits in the hold register
  err_evt_t   err_q;
  err_evt_t   err_hold_q;
  err_evt_t   aw_evt;
  err_evt_t   ar_evt;

  // permission of this cycle, see below
  logic       retire_ok;
  logic       aw_ready_q;
  logic       ar_ready_q;
  logic       count_held_d;
  logic       retire_ok_next;
  logic       err_hold_next;
  logic       front_clear;
  logic       count_held_q;

  // write address
  req_class_e aw_cls;
  err_kind_e  aw_err;
  axi_resp_e  aw_resp;
  logic       aw_burst_ok;
  logic       aw_atomic;
  logic       aw_push_ready;
  logic       aw_fire;
  logic       aw_head_valid;
  aw_entry_t  aw_head;
  logic       aw_pop;

  assign aw_atomic = axi_req_i.aw.lock || (axi_req_i.aw.user != '0);

  // verilator lint_off PINCONNECTEMPTY
  // the region attributes are folded into the class
  eb_capture_class u_aw_class (
      .addr_i    (axi_req_i.aw.addr),
      .len_i     (axi_req_i.aw.len),
      .size_i    (axi_req_i.aw.size),
      .burst_i   (axi_req_i.aw.burst),
      .atomic_i  (aw_atomic),
      .fw_i      (fw_i),
      .domain_i  (domain_i),
      .cls_o     (aw_cls),
      .err_o     (aw_err),
      .resp_o    (aw_resp),
      .burst_ok_o(aw_burst_ok),
      .device_o  (),
      .shared_o  ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // page of the last aw
  logic       page_hit;
  req_class_e page_cls;
  err_kind_e  bypass_err;
  axi_resp_e  bypass_resp;
  logic       page_region_err;

  eb_capture_page u_page (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .take_i      (aw_fire),
      .addr_i      (axi_req_i.aw.addr),
      .atomic_i    (aw_atomic),
      .burst_ok_i  (aw_burst_ok),
      .fw_i        (fw_i),
      .domain_i    (domain_i),
      .hit_o       (page_hit),
      .cls_o       (page_cls),
      .err_o       (bypass_err),
      .resp_o      (bypass_resp),
      .region_err_o(page_region_err)
  );

  // a page hit needs an aw accepted two cycles after reset at the earliest, so the beat taken with
  // its aw leaves reset out and keeps the reset tree off the w ready path
  logic aw_room;
  logic aw_fifo_valid;
  aw_entry_t aw_fifo_head;
  logic w_head_valid;

  assign aw_room = aw_ready_q;
  assign axi_rsp_o.aw_ready = aw_ready_q;
  assign aw_fire = axi_req_i.aw_valid && aw_ready_q;
  assign aw_head_valid = aw_fifo_valid || aw_fire;
  assign w_head_valid = aw_fifo_valid || (axi_req_i.aw_valid && aw_room && page_hit);
  assign aw_head = aw_fifo_valid ? aw_fifo_head : aw_entry_t'{
          aw: axi_req_i.aw,
          cls: page_cls,
          err: bypass_err,
          resp: bypass_resp
      };

  logic aw_full;
  logic aw_full_next;

  assign aw_push_ready = !aw_full;

  eb_capture_queue #(
      .Width($bits(aw_entry_t))
  ) u_aw_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (fence_clear_i),
      .push_i      (aw_fire && !(!aw_fifo_valid && aw_pop)),
      .push_data_i (aw_entry_t'{aw: axi_req_i.aw, cls: aw_cls, err: aw_err, resp: aw_resp}),
      .full_o      (aw_full),
      .full_next_o (aw_full_next),
      .head_valid_o(aw_fifo_valid),
      .head_o      (aw_fifo_head),
      .pop_i       (aw_pop && aw_fifo_valid)
  );

  // read address
  req_class_e ar_cls;
  err_kind_e  ar_err;
  axi_resp_e  ar_resp;
  logic       ar_push_ready;
  logic       ar_fire;
  logic       ar_head_valid;
  ar_entry_t  ar_head;
  logic       ar_pop;
  logic       ar_full;
  logic       ar_full_next;

  // verilator lint_off PINCONNECTEMPTY
  // a read is always classified in full before it is dispatched
  eb_capture_class u_ar_class (
      .addr_i    (axi_req_i.ar.addr),
      .len_i     (axi_req_i.ar.len),
      .size_i    (axi_req_i.ar.size),
      .burst_i   (axi_req_i.ar.burst),
      .atomic_i  (axi_req_i.ar.lock),
      .fw_i      (fw_i),
      .domain_i  (domain_i),
      .cls_o     (ar_cls),
      .err_o     (ar_err),
      .resp_o    (ar_resp),
      .burst_ok_o(),
      .device_o  (),
      .shared_o  ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign ar_push_ready = !ar_full;
  assign axi_rsp_o.ar_ready = ar_ready_q;
  assign ar_fire = axi_req_i.ar_valid && ar_ready_q;

  eb_capture_queue #(
      .Width($bits(ar_entry_t))
  ) u_ar_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (fence_clear_i),
      .push_i      (ar_fire),
      .push_data_i (ar_entry_t'{ar: axi_req_i.ar, cls: ar_cls, err: ar_err, resp: ar_resp}),
      .full_o      (ar_full),
      .full_next_o (ar_full_next),
      .head_valid_o(ar_head_valid),
      .head_o      (ar_head),
      .pop_i       (ar_pop)
  );

  // error events
  always_comb begin
    aw_evt       = '0;
    aw_evt.valid = aw_fire && (aw_err != ErrNone) && !halt_i;
    aw_evt.kind  = aw_err;
    aw_evt.pair  = Pair;
    aw_evt.addr  = axi_req_i.aw.addr;
    ar_evt       = '0;
    ar_evt.valid = ar_fire && (ar_err != ErrNone) && !halt_i;
    ar_evt.kind  = ar_err;
    ar_evt.pair  = Pair;
    ar_evt.addr  = axi_req_i.ar.addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q      <= '0;
      err_hold_q <= '0;
    end else if (err_hold_q.valid) begin
      err_q      <= err_hold_q;
      err_hold_q <= '0;
    end else if (aw_evt.valid) begin
      err_q      <= aw_evt;
      err_hold_q <= ar_evt;
    end else begin
      err_q <= ar_evt;
    end
  end

  assign err_o = err_q;

  // requests waiting for a response
  logic                  rd_alloc;
  rsp_dest_e             rd_alloc_dest;
  core_id_t              rd_alloc_id;
  seq_t                  rd_alloc_seq;
  logic                  rd_alloc_by_write;
  logic      [BeatW-1:0] rd_alloc_beats;
  axi_resp_e             rd_alloc_resp;
  logic                  rd_room;
  logic                  wr_alloc;
  logic                  wr_room;
  logic                  rsp_idle;

  // write beats
  // a write for the i/o unit leaves from the registered head alone, which keeps the aw input and
  // its classification off the request path; a cacheable write still takes its first beat in the
  // cycle its aw is accepted
  logic      [      7:0] beat_q;
  logic                  w_last;
  logic                  w_err;
  logic                  w_to_sb;
  logic                  w_room;
  logic                  w_returns;
  logic                  w_rd_alloc;
  logic                  w_live;
  logic                  w_fire;
  logic                  w_front_wait;
  logic                  w_io_head;
  logic                  w_io_last;
  logic                  w_io_front_wait;
  logic                  w_io_want;
  logic                  w_io_sel;
  logic                  w_err_known;
  logic                  w_front_held_back;
  addr_t                 beat_addr;
  addr_t                 io_beat_addr;

  function automatic addr_t beat_address(addr_t start_addr, axi_burst_e burst,
                                         logic [BeatIdxW-1:0] len, logic [7:0] beat);
    logic  [BeatIdxW-1:0] start;
    logic  [BeatIdxW-1:0] mask;
    addr_t                addr;
    start = start_addr[LineOffW-1:BeatOffW];
    mask = (burst == BurstWrap) ? len : '1;
    addr = start_addr;
    addr[LineOffW-1:BeatOffW] = (start & ~mask) | ((start + beat[BeatIdxW-1:0]) & mask);
    if (beat != '0) begin
      addr[BeatOffW-1:0] = '0;
    end
    return addr;
  endfunction

  // an atomic that returns a value (AWATOP[5] set) also owes an r beat
  assign w_returns = aw_head.aw.user[AtopW-1];
  assign w_last = (beat_q == aw_head.aw.len);
  assign w_err = (aw_head.err != ErrNone);
  assign w_to_sb = !Checker && (aw_head.cls == ClsCache);
  // every beat waits for a free write tracker, so that w ready does not depend on the aw's len
  assign w_room = wr_room && (!w_returns || rd_room);
  assign w_live = w_head_valid && !halt_i && !w_err && retire_ok && w_room && !w_front_wait;

  assign w_io_head = !Checker && aw_fifo_valid && (aw_fifo_head.err == ErrNone) &&
                     (aw_fifo_head.cls != ClsCache);
  assign w_io_last = (beat_q == aw_fifo_head.aw.len);
  assign w_io_want = w_io_head && axi_req_i.w_valid && !halt_i && retire_ok &&
                     (!w_io_last || wr_room) &&
                     (!aw_fifo_head.aw.user[AtopW-1] || rd_room) && !w_io_front_wait;
  // the i/o request carries the write from its registered head on, so its ready can be formed
  // before the beat is valid
  assign w_io_sel = w_io_head;

  // w ready is formed from the aw's valid, addr, len, user and lock alone (Port timing); a beat
  // taken with its aw waits like a good one when its size or burst is refused, and is dropped
  assign w_err_known = aw_fifo_valid ? (aw_fifo_head.err != ErrNone) : page_region_err;
  assign w_front_held_back = !Checker && !w_err_known && (beat_q == '0) &&
                             ((aw_head.cls == ClsAtomShared) ||
                              (store_close_i && (aw_head.cls == ClsCache))) && !front_clear;

  // a cacheable beat is taken when the head write's line is in the pair's gather register
  logic sb_line_hit;

  assign sb_line_hit = sb_wr_ready_i && (aw_head.aw.addr[AddrW-1:LineOffW] == sb_wr_line_i) &&
                       (epoch_i == sb_wr_epoch_i);

  always_comb begin
    axi_rsp_o.w_ready = 1'b0;
    if (w_head_valid && w_room && !fence_clear_i) begin
      if (halt_i) begin
        axi_rsp_o.w_ready = 1'b1;
      end else if (w_err_known) begin
        axi_rsp_o.w_ready = retire_ok;
      end else if (w_front_held_back) begin
        axi_rsp_o.w_ready = 1'b0;
      end else if (Checker) begin
        axi_rsp_o.w_ready = retire_ok && cmp_wr_ready_i;
      end else if (w_to_sb) begin
        axi_rsp_o.w_ready = retire_ok && cmp_wr_ready_i && sb_line_hit;
      end else begin
        axi_rsp_o.w_ready = aw_fifo_valid && retire_ok && cmp_wr_ready_i && io_req_ready_i;
      end
    end
  end

  assign w_fire = axi_req_i.w_valid && axi_rsp_o.w_ready;
  assign aw_pop = w_fire && w_last;

  // beat address inside the line, wrap keeps the upper beat bits of the start
  assign beat_addr = beat_address(
      aw_head.aw.addr, aw_head.aw.burst, aw_head.aw.len[BeatIdxW-1:0], beat_q
  );
  assign io_beat_addr = beat_address(
      aw_fifo_head.aw.addr, aw_fifo_head.aw.burst, aw_fifo_head.aw.len[BeatIdxW-1:0], beat_q
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (fence_clear_i) begin
      beat_q <= '0;
    end else if (w_fire) begin
      beat_q <= w_last ? '0 : beat_q + 1'b1;
    end
  end

  req_attr_t w_attr;

  assign w_attr = '{
          cls: aw_head.cls,
          atop: aw_head.aw.user,
          lock: aw_head.aw.lock,
          cache: aw_head.aw.cache,
          prot: aw_head.aw.prot,
          size: aw_head.aw.size,
          burst: aw_head.aw.burst,
          len: aw_head.aw.len
      };

  assign sb_wr_valid_o = w_live && w_to_sb && axi_req_i.w_valid && cmp_wr_ready_i && sb_line_hit;
  assign sb_wait_o = w_live && w_to_sb && axi_req_i.w_valid && cmp_wr_ready_i && !sb_line_hit;

  // The head write asks for its line while the gather register holds another. An arriving aw
  // is classified in full here, because the request goes to a register of the store buffer.
  req_class_e sb_head_cls;
  logic sb_head_ok;
  logic sb_head_front;

  assign sb_head_cls = aw_fifo_valid ? aw_fifo_head.cls : aw_cls;
  assign sb_head_ok = aw_fifo_valid ? (aw_fifo_head.err == ErrNone) :
                      (axi_req_i.aw_valid && aw_room && (aw_err == ErrNone));
  assign sb_head_front = store_close_i && (beat_q == '0) && !front_clear;
  assign sb_head_valid_o = !Checker && sb_head_ok && (sb_head_cls == ClsCache) && !halt_i &&
                           retire_ok && w_room && !fence_clear_i && !sb_head_front && !sb_line_hit;
  assign sb_head_o = '{addr: beat_addr, epoch: epoch_i};

  // the store buffer allocates only while a write may retire, from registered state alone
  assign sb_perm_o = !Checker && retire_ok && !halt_i && !fence_clear_i &&
                     (!store_close_i || front_clear);
  assign sb_wr_o = '{
          addr: beat_addr,
          data: axi_req_i.w.data,
          strb: axi_req_i.w.strb,
          epoch: epoch_i
      };

  always_comb begin
    cmp_wr_valid_o = 1'b0;
    if (w_live && axi_req_i.w_valid) begin
      if (Checker) begin
        cmp_wr_valid_o = 1'b1;
      end else if (w_to_sb) begin
        cmp_wr_valid_o = sb_line_hit;
      end
    end
    if (w_io_want) begin
      cmp_wr_valid_o = io_req_ready_i;
    end
  end

  assign cmp_wr_o = '{
          addr: beat_addr,
          data: axi_req_i.w.data,
          strb: axi_req_i.w.strb,
          attr: w_attr,
          epoch: epoch_i,
          last: axi_req_i.w.last
      };

  // every write waits in the tracker for its b, answered here or from outside
  rsp_dest_e wr_alloc_dest;
  axi_resp_e wr_alloc_resp;

  assign wr_alloc = w_fire && w_last;

  always_comb begin
    wr_alloc_dest = DestLocal;
    wr_alloc_resp = RespOkay;
    if (!halt_i) begin
      if (w_err) begin
        wr_alloc_resp = aw_head.resp;
      end else if (Checker) begin
        wr_alloc_dest = DestCmp;
      end else if (!w_to_sb) begin
        wr_alloc_dest = DestIo;
      end
    end
  end

  // the margin close of a device write leaves from a register, a cycle after the last beat
  logic close_margin;
  logic close_margin_q;

  assign close_margin = !Checker && w_fire && w_last && !halt_i && !w_err &&
                        aw_fifo_valid && (aw_fifo_head.cls == ClsDevice);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_margin_q <= 1'b0;
    end else begin
      close_margin_q <= close_margin && !halt_i;
    end
  end

  assign close_margin_o = close_margin_q && !halt_i;

  // read dispatch
  logic ar_err_head;
  logic ar_cache;
  logic ar_live;
  logic ar_front_wait;
  logic ar_yield;

  assign ar_err_head = (ar_head.err != ErrNone);
  assign ar_cache = (ar_head.cls == ClsCache);
  assign ar_live = ar_head_valid && !halt_i && !ar_err_head && rd_room && !ar_front_wait &&
                   !ar_yield &&
                   (ar_cache || (retire_ok && !w_io_sel));

  assign fwd_req_valid_o = !Checker && ar_live && ar_cache && cmp_rd_ready_i;
  assign fwd_req_o = '{
          id: ar_head.ar.id,
          addr: ar_head.ar.addr,
          len: ar_head.ar.len,
          size: ar_head.ar.size,
          burst: ar_head.ar.burst,
          epoch: epoch_i,
          gen: gen_q
      };

  always_comb begin
    cmp_rd_valid_o = 1'b0;
    if (ar_live) begin
      if (Checker) begin
        cmp_rd_valid_o = 1'b1;
      end else if (ar_cache) begin
        cmp_rd_valid_o = fwd_req_ready_i;
      end else begin
        cmp_rd_valid_o = io_req_ready_i;
      end
    end
  end

  assign cmp_rd_o = '{
          id: ar_head.ar.id,
          addr: ar_head.ar.addr,
          attr: '{
              cls: ar_head.cls,
              atop: '0,
              lock: ar_head.ar.lock,
              cache: ar_head.ar.cache,
              prot: ar_head.ar.prot,
              size: ar_head.ar.size,
              burst: ar_head.ar.burst,
              len: ar_head.ar.len
          },
          epoch: epoch_i
      };

  logic ar_io_valid;
  logic ar_sent;
  logic ar_drop;

  assign ar_io_valid = !Checker && ar_live && !ar_cache && cmp_rd_ready_i;
  assign ar_sent = cmp_rd_valid_o && cmp_rd_ready_i;
  assign ar_drop = ar_head_valid && rd_room && !ar_yield && (halt_i || ar_err_head);
  assign ar_pop = ar_sent || ar_drop;

  // the read tracker takes one entry a cycle, so reads wait while an atomic that returns a value
  // stands at the write head
  assign ar_yield = w_head_valid && w_returns;
  assign w_rd_alloc = w_fire && w_last && w_returns;
  assign rd_alloc = ar_pop || w_rd_alloc;

  always_comb begin
    rd_alloc_dest = DestLocal;
    rd_alloc_id = ar_head.ar.id;
    rd_alloc_seq = rd_seq_q;
    rd_alloc_by_write = 1'b0;
    rd_alloc_beats = BeatW'(ar_head.ar.len) + BeatW'(1);
    rd_alloc_resp = halt_i ? RespOkay : ar_head.resp;
    if (w_rd_alloc) begin
      rd_alloc_id = aw_head.aw.id;
      rd_alloc_seq = wr_seq_q;
      rd_alloc_by_write = 1'b1;
      rd_alloc_beats = BeatW'(1);
      rd_alloc_resp = halt_i ? RespOkay : aw_head.resp;
      if (!halt_i && !w_err) begin
        rd_alloc_dest = Checker ? DestCmp : DestIo;
      end
    end else if (ar_sent) begin
      if (Checker) begin
        rd_alloc_dest = DestCmp;
      end else if (ar_cache) begin
        rd_alloc_dest = DestFwd;
      end else begin
        rd_alloc_dest = DestIo;
      end
    end
  end

  // device accesses and atomics, the write beats take precedence
  io_kind_e w_io_kind;
  io_kind_e ar_io_kind;

  always_comb begin
    if (aw_fifo_head.cls == ClsDevice) begin
      w_io_kind = IoDevWrite;
    end else if (aw_fifo_head.aw.user == '0) begin
      w_io_kind = IoExclWrite;
    end else if (aw_fifo_head.cls == ClsAtomShared) begin
      w_io_kind = IoAtomShared;
    end else begin
      w_io_kind = IoAtomPriv;
    end
    ar_io_kind = (ar_head.cls == ClsDevice) ? IoDevRead : IoExclRead;
  end

  always_comb begin
    io_req_valid_o = 1'b0;
    io_req_o = '0;
    io_req_o.epoch = epoch_i;
    io_req_o.gen = gen_q;
    if (w_io_sel) begin
      io_req_valid_o = w_io_want && cmp_wr_ready_i;
      io_req_o.kind  = w_io_kind;
      io_req_o.id    = aw_fifo_head.aw.id;
      io_req_o.addr  = io_beat_addr;
      io_req_o.len   = aw_fifo_head.aw.len;
      io_req_o.size  = aw_fifo_head.aw.size;
      io_req_o.burst = aw_fifo_head.aw.burst;
      io_req_o.atop  = aw_fifo_head.aw.user;
      io_req_o.shared = (aw_fifo_head.cls == ClsAtomShared);
      io_req_o.data  = axi_req_i.w.data;
      io_req_o.strb  = axi_req_i.w.strb;
      io_req_o.last  = w_io_last;
    end else begin
      io_req_valid_o = ar_io_valid;
      io_req_o.kind  = ar_io_kind;
      io_req_o.id    = ar_head.ar.id;
      io_req_o.addr  = ar_head.ar.addr;
      io_req_o.len   = ar_head.ar.len;
      io_req_o.size  = ar_head.ar.size;
      io_req_o.burst = ar_head.ar.burst;
      io_req_o.shared = (ar_head.cls == ClsAtomShared);
      io_req_o.last  = 1'b1;
    end
  end

  // closes in front
  // a device read, a shared atomic and, after a device write of the epoch, the next cacheable
  // store leave only at the first instruction of an epoch; until then they are held and close
  // the epoch in front of themselves, so none is taken by the epoch that is closing
  logic ar_front;
  logic w_front;
  logic w_front_held;

  assign ar_front = !Checker && !ar_err_head &&
                    ((ar_head.cls == ClsDevice) || (ar_head.cls == ClsAtomShared));
  assign w_front = !Checker && !w_err && (beat_q == '0) &&
                   ((aw_head.cls == ClsAtomShared) || (store_close_i && (aw_head.cls == ClsCache)));
  assign ar_front_wait = ar_front && !front_clear;
  assign w_front_wait = w_front && !front_clear;
  assign w_io_front_wait = (beat_q == '0) && (aw_fifo_head.cls == ClsAtomShared) && !front_clear;

  // the close is raised from the registered head, so a held write that came in this cycle
  // raises it one cycle later
  assign w_front_held = !Checker && aw_fifo_valid && (aw_fifo_head.err == ErrNone) &&
                        (beat_q == '0) && !front_clear &&
                        ((aw_fifo_head.cls == ClsAtomShared) ||
                         (store_close_i && (aw_fifo_head.cls == ClsCache)));
  assign close_front_o = !halt_i && ((ar_head_valid && ar_front_wait) || w_front_held);

  // retire permission
  // a write, or a read that waits for the limit, must be the core's oldest unretired
  // instruction while it stands at this port (rule K2), so the count cannot have moved since the
  // last cycle and the permission from that count holds as it is; a request that has just come
  // takes the permission that allows for a rise of 2, which costs a cycle only at the limit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_held_q <= 1'b0;
    end else begin
      count_held_q <= count_held_d;
    end
  end

  assign retire_ok = count_held_q ? retire_ok_i : retire_any_i;

  // aw and ar ready leave from registers, formed from the state of the next cycle
  assign count_held_d = ((axi_req_i.aw_valid || aw_fifo_valid || axi_req_i.w_valid)
                         && !(w_fire && w_last))
      || (ar_head_valid && !ar_cache && !ar_err_head);
  assign retire_ok_next = count_held_d ? retire_ok_next_i : retire_any_next_i;
  assign err_hold_next = !err_hold_q.valid && aw_evt.valid && ar_evt.valid;

  always_ff @(posedge clk_i or negedge early_rst_ni) begin
    if (!early_rst_ni) begin
      aw_ready_q <= 1'b0;
      ar_ready_q <= 1'b0;
    end else begin
      aw_ready_q <= !aw_full_next && !err_hold_next && (retire_ok_next || halt_next_i) &&
          !fence_clear_next_i;
      ar_ready_q <= !ar_full_next && !err_hold_next && !fence_clear_next_i;
    end
  end

  `EB_ASSERT(a_aw_ready_room, aw_ready_q |-> aw_push_ready && !err_hold_q.valid && !fence_clear_i)
  `EB_ASSERT(a_ar_ready_room, ar_ready_q |-> ar_push_ready && !err_hold_q.valid && !fence_clear_i)
  `EB_ASSERT(a_aw_ready_permitted, aw_ready_q |-> retire_ok || halt_i)
  assign front_clear = count_held_q && front_clear_i;

  // request ordinals, restarted at every halt like the compare counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_seq_q <= '0;
      wr_seq_q <= '0;
    end else if (halt_i) begin
      rd_seq_q <= '0;
      wr_seq_q <= '0;
    end else begin
      if (ar_sent) begin
        rd_seq_q <= rd_seq_q + 1'b1;
      end
      if (w_fire && w_last && !w_err) begin
        wr_seq_q <= wr_seq_q + 1'b1;
      end
    end
  end

  eb_capture_rsp #(
      .Checker  (Checker),
      .RdEntries(RdEntries),
      .WrEntries(WrEntries),
      .BeatW    (BeatW)
  ) u_rsp (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .halt_i             (halt_i),
      .gen_i              (gen_q),
      .clear_i            (fence_clear_i),
      .rd_alloc_i         (rd_alloc),
      .rd_alloc_id_i      (rd_alloc_id),
      .rd_alloc_dest_i    (rd_alloc_dest),
      .rd_alloc_seq_i     (rd_alloc_seq),
      .rd_alloc_by_write_i(rd_alloc_by_write),
      .rd_alloc_beats_i   (rd_alloc_beats),
      .rd_alloc_resp_i    (rd_alloc_resp),
      .rd_room_o          (rd_room),
      .wr_alloc_i         (wr_alloc),
      .wr_alloc_id_i      (aw_head.aw.id),
      .wr_alloc_dest_i    (wr_alloc_dest),
      .wr_alloc_seq_i     (wr_seq_q),
      .wr_alloc_resp_i    (wr_alloc_resp),
      .wr_room_o          (wr_room),
      .idle_o             (rsp_idle),
      .r_valid_o          (axi_rsp_o.r_valid),
      .r_o                (axi_rsp_o.r),
      .r_ready_i          (axi_req_i.r_ready),
      .b_valid_o          (axi_rsp_o.b_valid),
      .b_o                (axi_rsp_o.b),
      .b_ready_i          (axi_req_i.b_ready),
      .repl_r_valid_o     (repl_r_valid_o),
      .repl_r_o           (repl_r_o),
      .repl_b_valid_o     (repl_b_valid_o),
      .repl_b_o           (repl_b_o),
      .chk_r_valid_i      (chk_r_valid_i),
      .chk_r_i            (chk_r_i),
      .chk_r_ready_o      (chk_r_ready_o),
      .chk_b_valid_i      (chk_b_valid_i),
      .chk_b_i            (chk_b_i),
      .chk_b_ready_o      (chk_b_ready_o),
      .fwd_rsp_valid_i    (fwd_rsp_valid_i),
      .fwd_rsp_i          (fwd_rsp_i),
      .fwd_rsp_ready_o    (fwd_rsp_ready_o),
      .io_rsp_valid_i     (io_rsp_valid_i),
      .io_rsp_i           (io_rsp_i),
      .io_rsp_ready_o     (io_rsp_ready_o)
  );

  assign idle_o = !aw_head_valid && !ar_head_valid && rsp_idle;

  // a later read presented or queued behind a device read or shared atomic at the head; the
  // core may present it as soon as the held read is in the queue (rule K1)
  assign read_behind_o = ar_head_valid && !ar_err_head &&
                         ((ar_head.cls == ClsDevice) || (ar_head.cls == ClsAtomShared)) &&
                         (ar_full || axi_req_i.ar_valid);

  // core side handshakes
  `EB_ASSERT(a_aw_stable,
             axi_req_i.aw_valid && !axi_rsp_o.aw_ready |=> axi_req_i.aw_valid && $stable
             (axi_req_i.aw))
  `EB_ASSERT(a_ar_stable,
             axi_req_i.ar_valid && !axi_rsp_o.ar_ready |=> axi_req_i.ar_valid && $stable
             (axi_req_i.ar))
  `EB_ASSERT(a_w_stable,
             axi_req_i.w_valid && !axi_rsp_o.w_ready && !halt_i |=> axi_req_i.w_valid && $stable
             (axi_req_i.w))
  `EB_ASSERT(a_one_accept,
             sb_wr_valid_o |-> cmp_wr_valid_o && cmp_wr_ready_i && axi_rsp_o.w_ready)
  `EB_ASSERT(a_sb_line_taken, sb_wr_valid_o |-> sb_wr_ready_i &&
                              (sb_wr_o.addr[AddrW-1:LineOffW] == sb_wr_line_i) &&
                              (sb_wr_o.epoch == sb_wr_epoch_i))
  `EB_ASSERT(a_io_one_user, !(w_io_want && ar_io_valid))
  `EB_ASSERT(a_one_read_alloc, !(ar_pop && w_rd_alloc))
  `EB_ASSERT(a_io_write_registered,
             io_req_valid_o && io_req_ready_i && w_io_want |-> aw_fifo_valid && w_fire)
  `EB_ASSERT(a_front_read, ar_sent && ar_front |-> front_clear)
  `EB_ASSERT(a_front_write, w_fire && w_front && !halt_i |-> front_clear)
  `EB_ASSERT(a_front_no_close, front_clear |-> !close_front_o)
  `EB_ASSERT(a_any_within_ok, retire_any_i |-> retire_ok_i)
  `EB_ASSERT(a_w_after_aw, w_fire |-> w_head_valid)
  `EB_ASSERT(a_err_known_early, w_err_known |-> w_err)
  `EB_ASSERT(a_io_last, io_req_valid_o && w_io_want |-> w_io_last == axi_req_i.w.last)
  `EB_ASSERT(a_page_class,
             aw_fire && page_hit && $stable(fw_i) && $stable(domain_i)
             |-> (page_cls == aw_cls) && (bypass_err == aw_err) && (bypass_resp == aw_resp))
  `EB_ASSERT(
      a_halt_no_dispatch,
      halt_i |-> !sb_wr_valid_o && !sb_head_valid_o && !cmp_wr_valid_o && !cmp_rd_valid_o && !fwd_req_valid_o && !io_req_valid_o)

endmodule
