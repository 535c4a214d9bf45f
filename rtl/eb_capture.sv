`include "eb_assert.svh"

// verilator lint_off SYNCASYNCNET
// readies are gated with rst_ni so that no port accepts while reset is asserted
module eb_capture
  import eb_pkg::*;
#(
    parameter pair_t Pair    = '0,
    parameter bit    Checker = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // core port
    input  core_req_t axi_req_i,
    output core_rsp_t axi_rsp_o,

    // configuration
    input fw_table_t fw_i,
    input domain_t   domain_i,

    // epoch state of this core
    input  epoch_t epoch_i,
    input  logic   retire_ok_i,
    input  logic   halt_i,
    input  logic   front_clear_i,
    input  logic   store_close_i,
    output logic   idle_o,

    // close requests
    output logic close_front_o,
    output logic close_margin_o,

    // main writes into the store buffer
    output logic   sb_wr_valid_o,
    output sb_wr_t sb_wr_o,
    input  logic   sb_wr_ready_i,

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

  localparam logic [1:0] DestFwd = 2'd0;
  localparam logic [1:0] DestIo = 2'd1;
  localparam logic [1:0] DestCmp = 2'd2;
  localparam logic [1:0] DestLocal = 2'd3;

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
  err_evt_t         err_q;
  err_evt_t         err_hold_q;
  err_evt_t         aw_evt;
  err_evt_t         ar_evt;

  // write address
  req_class_e       aw_cls;
  err_kind_e        aw_err;
  axi_resp_e        aw_resp;
  logic             aw_push_ready;
  logic             aw_fire;
  logic             aw_head_valid;
  aw_entry_t        aw_head;
  logic             aw_pop;
  logic       [1:0] aw_cnt;

  eb_capture_class u_aw_class (
      .addr_i  (axi_req_i.aw.addr),
      .len_i   (axi_req_i.aw.len),
      .size_i  (axi_req_i.aw.size),
      .burst_i (axi_req_i.aw.burst),
      .atomic_i(axi_req_i.aw.lock || (axi_req_i.aw.user != '0)),
      .fw_i    (fw_i),
      .domain_i(domain_i),
      .cls_o   (aw_cls),
      .err_o   (aw_err),
      .resp_o  (aw_resp)
  );

  assign axi_rsp_o.aw_ready = aw_push_ready && !err_hold_q.valid && (retire_ok_i || halt_i);
  assign aw_fire = axi_req_i.aw_valid && axi_rsp_o.aw_ready;
  logic aw_fifo_valid;
  aw_entry_t aw_fifo_head;
  assign aw_head_valid = aw_fifo_valid || aw_fire;
  assign aw_head = aw_fifo_valid ? aw_fifo_head : aw_entry_t'{
          aw: axi_req_i.aw,
          cls: aw_cls,
          err: aw_err,
          resp: aw_resp
      };

  eb_fifo #(
      .Width($bits(aw_entry_t)),
      .Depth(2)
  ) u_aw_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(aw_fire && !(!aw_fifo_valid && aw_pop)),
      .push_data_i (aw_entry_t'{aw: axi_req_i.aw, cls: aw_cls, err: aw_err, resp: aw_resp}),
      .push_ready_o(aw_push_ready),
      .pop_valid_o (aw_fifo_valid),
      .pop_data_o  (aw_fifo_head),
      .pop_ready_i (aw_pop && aw_fifo_valid),
      .count_o     (aw_cnt)
  );

  // read address
  req_class_e       ar_cls;
  err_kind_e        ar_err;
  axi_resp_e        ar_resp;
  logic             ar_push_ready;
  logic             ar_fire;
  logic             ar_head_valid;
  ar_entry_t        ar_head;
  logic             ar_pop;
  logic       [1:0] ar_cnt;

  eb_capture_class u_ar_class (
      .addr_i  (axi_req_i.ar.addr),
      .len_i   (axi_req_i.ar.len),
      .size_i  (axi_req_i.ar.size),
      .burst_i (axi_req_i.ar.burst),
      .atomic_i(axi_req_i.ar.lock),
      .fw_i    (fw_i),
      .domain_i(domain_i),
      .cls_o   (ar_cls),
      .err_o   (ar_err),
      .resp_o  (ar_resp)
  );

  assign axi_rsp_o.ar_ready = ar_push_ready && !err_hold_q.valid;
  assign ar_fire = axi_req_i.ar_valid && axi_rsp_o.ar_ready;

  eb_fifo #(
      .Width($bits(ar_entry_t)),
      .Depth(2)
  ) u_ar_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(ar_fire),
      .push_data_i (ar_entry_t'{ar: axi_req_i.ar, cls: ar_cls, err: ar_err, resp: ar_resp}),
      .push_ready_o(ar_push_ready),
      .pop_valid_o (ar_head_valid),
      .pop_data_o  (ar_head),
      .pop_ready_i (ar_pop),
      .count_o     (ar_cnt)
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

  // trackers of requests waiting for a response, one search port per source
  localparam int unsigned RdPorts = 4;
  localparam int unsigned WrPorts = 3;
  localparam int unsigned RdPortFwd = 0;
  localparam int unsigned RdPortIo = 1;
  localparam int unsigned RdPortChk = 2;
  localparam int unsigned RdPortLocal = 3;
  localparam int unsigned WrPortIo = 0;
  localparam int unsigned WrPortChk = 1;
  localparam int unsigned WrPortLocal = 2;

  logic                         rd_alloc;
  logic      [        1:0]      rd_alloc_dest;
  logic                         rd_room;
  logic                         rd_empty;
  logic      [RdPorts-1:0]      rd_any;
  logic      [RdPorts-1:0][1:0] rd_dest;
  logic      [RdPorts-1:0]      rd_use_id;
  core_id_t  [RdPorts-1:0]      rd_id;
  logic      [RdPorts-1:0]      rd_found;
  logic      [RdPorts-1:0]      rd_exists;
  core_id_t  [RdPorts-1:0]      rd_found_id;
  seq_t      [RdPorts-1:0]      rd_found_seq;
  logic      [RdPorts-1:0]      rd_found_last;
  axi_resp_e [RdPorts-1:0]      rd_found_resp;
  logic                         rd_consume;
  logic      [        1:0]      rd_port;

  logic                         wr_alloc;
  logic                         wr_room;
  logic                         wr_empty;
  logic      [WrPorts-1:0]      wr_any;
  logic      [WrPorts-1:0][1:0] wr_dest;
  logic      [WrPorts-1:0]      wr_use_id;
  core_id_t  [WrPorts-1:0]      wr_id;
  logic      [WrPorts-1:0]      wr_found;
  logic      [WrPorts-1:0]      wr_exists;
  core_id_t  [WrPorts-1:0]      wr_found_id;
  seq_t      [WrPorts-1:0]      wr_found_seq;
  logic      [WrPorts-1:0]      wr_found_last;
  axi_resp_e [WrPorts-1:0]      wr_found_resp;
  logic                         wr_consume;
  logic      [        1:0]      wr_port;

  // write beats
  logic      [        7:0]      beat_q;
  logic                         w_last;
  logic                         w_err;
  logic                         w_to_sb;
  logic                         w_to_io;
  logic                         w_room;
  logic                         w_live;
  logic                         w_fire;
  logic                         w_io_want;
  logic                         w_front_wait;
  addr_t                        beat_addr;

  assign w_last = (beat_q == aw_head.aw.len);
  assign w_err = (aw_head.err != ErrNone);
  assign w_to_sb = !Checker && (aw_head.cls == ClsCache);
  assign w_to_io = !Checker && (aw_head.cls != ClsCache);
  assign w_room = !w_last || wr_room;
  assign w_live = aw_head_valid && !halt_i && !w_err && retire_ok_i && w_room && !w_front_wait;
  assign w_io_want = w_live && w_to_io && axi_req_i.w_valid;

  always_comb begin
    axi_rsp_o.w_ready = 1'b0;
    if (aw_head_valid && w_room) begin
      if (halt_i) begin
        axi_rsp_o.w_ready = 1'b1;
      end else if (w_err) begin
        axi_rsp_o.w_ready = retire_ok_i;
      end else if (w_front_wait) begin
        axi_rsp_o.w_ready = 1'b0;
      end else if (Checker) begin
        axi_rsp_o.w_ready = retire_ok_i && cmp_wr_ready_i;
      end else if (w_to_sb) begin
        axi_rsp_o.w_ready = retire_ok_i && cmp_wr_ready_i && sb_wr_ready_i;
      end else begin
        axi_rsp_o.w_ready = retire_ok_i && cmp_wr_ready_i && io_req_ready_i;
      end
    end
  end

  assign w_fire = axi_req_i.w_valid && axi_rsp_o.w_ready;
  assign aw_pop = w_fire && w_last;

  // beat address inside the line, wrap keeps the upper beat bits of the start
  always_comb begin
    logic [BeatIdxW-1:0] start;
    logic [BeatIdxW-1:0] mask;
    logic [BeatIdxW-1:0] beat;
    start = aw_head.aw.addr[LineOffW-1:BeatOffW];
    mask = (aw_head.aw.burst == BurstWrap) ? aw_head.aw.len[BeatIdxW-1:0] : '1;
    beat = (start & ~mask) | ((start + beat_q[BeatIdxW-1:0]) & mask);
    beat_addr = aw_head.aw.addr;
    beat_addr[LineOffW-1:BeatOffW] = beat;
    if (beat_q != '0) begin
      beat_addr[BeatOffW-1:0] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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
          size: aw_head.aw.size,
          burst: aw_head.aw.burst,
          len: aw_head.aw.len
      };

  assign sb_wr_valid_o = w_live && w_to_sb && axi_req_i.w_valid && cmp_wr_ready_i;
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
        cmp_wr_valid_o = sb_wr_ready_i;
      end else begin
        cmp_wr_valid_o = io_req_ready_i;
      end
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
  logic [1:0] wr_alloc_dest;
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

  assign close_margin_o = !Checker && w_fire && w_last && !halt_i && !w_err &&
                          (aw_head.cls == ClsDevice);

  // read dispatch
  logic ar_err_head;
  logic ar_cache;
  logic ar_live;
  logic ar_front_wait;

  assign ar_err_head = (ar_head.err != ErrNone);
  assign ar_cache = (ar_head.cls == ClsCache);
  assign ar_live = ar_head_valid && !halt_i && !ar_err_head && rd_room && !ar_front_wait &&
                   (ar_cache || (retire_ok_i && !w_io_want));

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
  assign ar_drop = ar_head_valid && rd_room && (halt_i || ar_err_head);
  assign ar_pop = ar_sent || ar_drop;
  assign rd_alloc = ar_pop;

  always_comb begin
    rd_alloc_dest = DestLocal;
    if (ar_sent) begin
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
    if (aw_head.cls == ClsDevice) begin
      w_io_kind = IoDevWrite;
    end else if (aw_head.aw.user == '0) begin
      w_io_kind = IoExclWrite;
    end else if (aw_head.cls == ClsAtomShared) begin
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
    if (w_io_want) begin
      io_req_valid_o = cmp_wr_ready_i;
      io_req_o.kind  = w_io_kind;
      io_req_o.id    = aw_head.aw.id;
      io_req_o.addr  = beat_addr;
      io_req_o.len   = aw_head.aw.len;
      io_req_o.size  = aw_head.aw.size;
      io_req_o.burst = aw_head.aw.burst;
      io_req_o.atop  = aw_head.aw.user;
      io_req_o.data  = axi_req_i.w.data;
      io_req_o.strb  = axi_req_i.w.strb;
      io_req_o.last  = axi_req_i.w.last;
    end else begin
      io_req_valid_o = ar_io_valid;
      io_req_o.kind  = ar_io_kind;
      io_req_o.id    = ar_head.ar.id;
      io_req_o.addr  = ar_head.ar.addr;
      io_req_o.len   = ar_head.ar.len;
      io_req_o.size  = ar_head.ar.size;
      io_req_o.burst = ar_head.ar.burst;
      io_req_o.last  = 1'b1;
    end
  end

  // closes in front
  // a device read, a shared atomic and, after a device write of the epoch, the next cacheable
  // store leave only at the first instruction of an epoch; until then they are held and close
  // the epoch in front of themselves, so none is taken by the epoch that is closing
  logic ar_front;
  logic w_front;

  assign ar_front = !Checker && !ar_err_head &&
                    ((ar_head.cls == ClsDevice) || (ar_head.cls == ClsAtomShared));
  assign w_front = !Checker && !w_err && (beat_q == '0) &&
                   ((aw_head.cls == ClsAtomShared) || (store_close_i && (aw_head.cls == ClsCache)));
  assign ar_front_wait = ar_front && !front_clear_i;
  assign w_front_wait = w_front && !front_clear_i;
  assign close_front_o = !halt_i && ((ar_head_valid && ar_front_wait) ||
                                     (aw_head_valid && w_front_wait));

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

  eb_capture_track #(
      .Entries(RdEntries),
      .BeatW  (BeatW),
      .Ports  (RdPorts)
  ) u_rd_track (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_i       (rd_alloc),
      .alloc_id_i    (ar_head.ar.id),
      .alloc_dest_i  (rd_alloc_dest),
      .alloc_seq_i   (rd_seq_q),
      .alloc_beats_i (BeatW'(ar_head.ar.len) + BeatW'(1)),
      .alloc_resp_i  (halt_i ? RespOkay : ar_head.resp),
      .room_o        (rd_room),
      .empty_o       (rd_empty),
      .match_any_i   (rd_any),
      .match_dest_i  (rd_dest),
      .match_use_id_i(rd_use_id),
      .match_id_i    (rd_id),
      .found_o       (rd_found),
      .exists_o      (rd_exists),
      .found_id_o    (rd_found_id),
      .found_seq_o   (rd_found_seq),
      .found_last_o  (rd_found_last),
      .found_resp_o  (rd_found_resp),
      .consume_i     (rd_consume),
      .consume_port_i(rd_port)
  );

  eb_capture_track #(
      .Entries(WrEntries),
      .BeatW  (1),
      .Ports  (WrPorts)
  ) u_wr_track (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_i       (wr_alloc),
      .alloc_id_i    (aw_head.aw.id),
      .alloc_dest_i  (wr_alloc_dest),
      .alloc_seq_i   (wr_seq_q),
      .alloc_beats_i (1'b1),
      .alloc_resp_i  (wr_alloc_resp),
      .room_o        (wr_room),
      .empty_o       (wr_empty),
      .match_any_i   (wr_any),
      .match_dest_i  (wr_dest),
      .match_use_id_i(wr_use_id),
      .match_id_i    (wr_id),
      .found_o       (wr_found),
      .exists_o      (wr_exists),
      .found_id_o    (wr_found_id),
      .found_seq_o   (wr_found_seq),
      .found_last_o  (wr_found_last),
      .found_resp_o  (wr_found_resp),
      .consume_i     (wr_consume),
      .consume_port_i(wr_port)
  );

  // r channel, one source a cycle
  typedef enum logic [2:0] {
    RSrcNone,
    RSrcHalt,
    RSrcFwd,
    RSrcIo,
    RSrcChk,
    RSrcLocal
  } r_src_e;

  logic    r_valid_q;
  core_r_t r_q;
  seq_t    r_seq_q;
  logic    r_repl_q;
  logic    r_free;
  logic    fwd_stale;
  logic    io_stale;
  logic    io_r;
  logic    io_b;
  r_src_e  r_src;
  logic    r_load;

  assign r_free = !r_valid_q || axi_req_i.r_ready;
  assign fwd_stale = fwd_rsp_valid_i && (fwd_rsp_i.gen != gen_q);
  assign io_stale = io_rsp_valid_i && (io_rsp_i.gen != gen_q);
  assign io_r = io_rsp_valid_i && !io_stale && !io_rsp_i.is_b;
  assign io_b = io_rsp_valid_i && !io_stale && io_rsp_i.is_b;

  // search criteria per source, the local port answers everything during a halt
  always_comb begin
    rd_any               = '0;
    rd_dest              = '0;
    rd_use_id            = '0;
    rd_id                = '0;
    rd_dest[RdPortFwd]   = DestFwd;
    rd_dest[RdPortIo]    = DestIo;
    rd_use_id[RdPortIo]  = 1'b1;
    rd_id[RdPortIo]      = io_rsp_i.id;
    rd_dest[RdPortChk]   = DestCmp;
    rd_use_id[RdPortChk] = 1'b1;
    rd_id[RdPortChk]     = chk_r_i.id;
    rd_dest[RdPortLocal] = DestLocal;
    rd_any[RdPortLocal]  = halt_i;
  end

  always_comb begin
    r_src   = RSrcNone;
    rd_port = 2'(RdPortLocal);
    if (halt_i) begin
      if (rd_found[RdPortLocal]) begin
        r_src = RSrcHalt;
      end
    end else if (!Checker && fwd_rsp_valid_i && !fwd_stale && rd_found[RdPortFwd]) begin
      r_src   = RSrcFwd;
      rd_port = 2'(RdPortFwd);
    end else if (!Checker && io_r && rd_found[RdPortIo]) begin
      r_src   = RSrcIo;
      rd_port = 2'(RdPortIo);
    end else if (Checker && chk_r_valid_i && rd_found[RdPortChk]) begin
      r_src   = RSrcChk;
      rd_port = 2'(RdPortChk);
    end else if (rd_found[RdPortLocal]) begin
      r_src = RSrcLocal;
    end
  end

  assign r_load = r_free && (r_src != RSrcNone);
  assign rd_consume = r_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_repl_q  <= 1'b0;
    end else if (r_load) begin
      r_valid_q <= 1'b1;
      r_repl_q  <= !Checker && ((r_src == RSrcFwd) || (r_src == RSrcIo));
    end else if (axi_req_i.r_ready) begin
      r_valid_q <= 1'b0;
      r_repl_q  <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_load) begin
      r_seq_q <= rd_found_seq[rd_port];
      r_q.id  <= rd_found_id[rd_port];
      case (r_src)
        RSrcFwd: begin
          r_q.data <= fwd_rsp_i.data;
          r_q.resp <= fwd_rsp_i.resp;
        end
        RSrcIo: begin
          r_q.data <= io_rsp_i.data;
          r_q.resp <= io_rsp_i.resp;
        end
        RSrcChk: begin
          r_q.data <= chk_r_i.data;
          r_q.resp <= chk_r_i.resp;
        end
        RSrcLocal: begin
          r_q.data <= '0;
          r_q.resp <= rd_found_resp[rd_port];
        end
        default: begin
          r_q.data <= '0;
          r_q.resp <= RespOkay;
        end
      endcase
      r_q.last <= rd_found_last[rd_port];
    end
  end

  assign axi_rsp_o.r_valid = r_valid_q;
  assign axi_rsp_o.r = r_q;
  assign repl_r_valid_o = r_valid_q && r_repl_q && axi_req_i.r_ready;
  assign repl_r_o = '{r: r_q, seq: r_seq_q};

  // b channel
  typedef enum logic [2:0] {
    BSrcNone,
    BSrcHalt,
    BSrcIo,
    BSrcChk,
    BSrcLocal
  } b_src_e;

  logic    b_valid_q;
  core_b_t b_q;
  seq_t    b_seq_q;
  logic    b_repl_q;
  logic    b_free;
  b_src_e  b_src;
  logic    b_load;

  assign b_free = !b_valid_q || axi_req_i.b_ready;

  always_comb begin
    wr_any               = '0;
    wr_dest              = '0;
    wr_use_id            = '0;
    wr_id                = '0;
    wr_dest[WrPortIo]    = DestIo;
    wr_use_id[WrPortIo]  = 1'b1;
    wr_id[WrPortIo]      = io_rsp_i.id;
    wr_dest[WrPortChk]   = DestCmp;
    wr_use_id[WrPortChk] = 1'b1;
    wr_id[WrPortChk]     = chk_b_i.id;
    wr_dest[WrPortLocal] = DestLocal;
    wr_any[WrPortLocal]  = halt_i;
  end

  always_comb begin
    b_src   = BSrcNone;
    wr_port = 2'(WrPortLocal);
    if (halt_i) begin
      if (wr_found[WrPortLocal]) begin
        b_src = BSrcHalt;
      end
    end else if (!Checker && io_b && wr_found[WrPortIo]) begin
      b_src   = BSrcIo;
      wr_port = 2'(WrPortIo);
    end else if (Checker && chk_b_valid_i && wr_found[WrPortChk]) begin
      b_src   = BSrcChk;
      wr_port = 2'(WrPortChk);
    end else if (wr_found[WrPortLocal]) begin
      b_src = BSrcLocal;
    end
  end

  assign b_load = b_free && (b_src != BSrcNone);
  assign wr_consume = b_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_repl_q  <= 1'b0;
    end else if (b_load) begin
      b_valid_q <= 1'b1;
      b_repl_q  <= !Checker && ((b_src == BSrcIo) ||
                                ((b_src == BSrcLocal) && (wr_found_resp[wr_port] == RespOkay)));
    end else if (axi_req_i.b_ready) begin
      b_valid_q <= 1'b0;
      b_repl_q  <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_load) begin
      b_q.id  <= wr_found_id[wr_port];
      b_seq_q <= wr_found_seq[wr_port];
      case (b_src)
        BSrcIo:    b_q.resp <= io_rsp_i.resp;
        BSrcChk:   b_q.resp <= chk_b_i.resp;
        BSrcLocal: b_q.resp <= wr_found_resp[wr_port];
        default:   b_q.resp <= RespOkay;
      endcase
    end
  end

  assign axi_rsp_o.b_valid = b_valid_q;
  assign axi_rsp_o.b = b_q;
  assign repl_b_valid_o = b_valid_q && b_repl_q && axi_req_i.b_ready;
  assign repl_b_o = '{b: b_q, seq: b_seq_q};

  // response readies, stale and halted responses are dropped
  assign fwd_rsp_ready_o = halt_i || fwd_stale || (r_load && (r_src == RSrcFwd));
  assign chk_r_ready_o = halt_i || (r_load && (r_src == RSrcChk));
  assign chk_b_ready_o = halt_i || (b_load && (b_src == BSrcChk));
  assign io_rsp_ready_o = halt_i || io_stale || (r_load && (r_src == RSrcIo)) ||
                          (b_load && (b_src == BSrcIo));

  assign idle_o = !aw_head_valid && !ar_head_valid && rd_empty && wr_empty && !r_valid_q &&
                  !b_valid_q;

  // verilator lint_off UNUSEDSIGNAL
  // write entries carry one beat, and the last flag of a response beat is taken from the tracked
  // length
  logic [WrPorts-1:0] wr_unused;
  logic [RdPorts-1:0] rd_exists_unused;
  core_id_t fwd_id_unused;
  logic [2:0] last_unused;
  logic [1:0] fifo_cnt_unused;
  // verilator lint_on UNUSEDSIGNAL

  assign wr_unused = wr_found_last ^ wr_exists;
  assign fifo_cnt_unused = aw_cnt ^ ar_cnt;
  assign rd_exists_unused = rd_exists;
  assign fwd_id_unused = fwd_rsp_i.id;
  assign last_unused = {chk_r_i.last, fwd_rsp_i.last, io_rsp_i.last};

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
  `EB_ASSERT(a_r_hold, axi_rsp_o.r_valid && !axi_req_i.r_ready |=> axi_rsp_o.r_valid && $stable
                       (axi_rsp_o.r))
  `EB_ASSERT(a_b_hold, axi_rsp_o.b_valid && !axi_req_i.b_ready |=> axi_rsp_o.b_valid && $stable
                       (axi_rsp_o.b))

  // responses only for outstanding requests
  `EB_ASSERT(a_fwd_rsp_owed, fwd_rsp_valid_i && !fwd_stale && !halt_i |-> rd_exists[RdPortFwd])
  `EB_ASSERT(a_io_rsp_owed, io_r && !halt_i |-> rd_exists[RdPortIo])
  if (Checker) begin : g_chk_asserts
    `EB_ASSERT(a_chk_r_owed, chk_r_valid_i && !halt_i |-> rd_exists[RdPortChk])
    `EB_ASSERT(a_chk_b_owed, chk_b_valid_i && !halt_i |-> wr_exists[WrPortChk])
  end
  `EB_ASSERT(a_fwd_in_order, (r_src == RSrcFwd) |-> rd_found_id[RdPortFwd] == fwd_rsp_i.id)
  `EB_ASSERT(a_r_owed, r_load |-> !rd_empty)
  `EB_ASSERT(a_b_owed, b_load |-> !wr_empty)
  `EB_ASSERT(
      a_one_accept,
      sb_wr_valid_o && sb_wr_ready_i |-> cmp_wr_valid_o && cmp_wr_ready_i && axi_rsp_o.w_ready)
  `EB_ASSERT(a_io_one_user, !(w_io_want && ar_io_valid))
  `EB_ASSERT(a_front_read, ar_sent && ar_front |-> front_clear_i)
  `EB_ASSERT(a_front_write, w_fire && w_front && !halt_i |-> front_clear_i)
  `EB_ASSERT(a_front_no_close, front_clear_i |-> !close_front_o)
  `EB_ASSERT(a_w_after_aw, w_fire |-> aw_head_valid)
  `EB_ASSERT(
      a_halt_no_dispatch,
      halt_i |-> !sb_wr_valid_o && !cmp_wr_valid_o && !cmp_rd_valid_o && !fwd_req_valid_o && !io_req_valid_o)

endmodule
