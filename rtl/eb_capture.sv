`include "eb_assert.svh"

module eb_capture
  import eb_pkg::*;
#(
    parameter pair_t Pair    = '0,
    parameter bit    Checker = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    // reset of the ready registers, released a cycle before rst_ni so that they accept in the
    // first cycle after the release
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
    // the checker's limit of its epoch is issued and stands in the next cycle
    input  logic   issued_next_i,
    input  logic   halt_i,
    input  logic   halt_next_i,
    input  logic   discard_i,
    input  logic   fence_clear_i,
    input  logic   fence_clear_next_i,
    input  logic   front_clear_i,
    input  logic   front_clear_next_i,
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
    input  logic       sb_wr_ready_next_i,

    // requests towards compare
    output logic                   cmp_wr_valid_o,
    output cmp_wr_t                cmp_wr_o,
    input  logic                   cmp_wr_ready_i,
    // a write whose AW or W beat is presented or queued and not yet taken
    output logic                   cmp_wr_wait_o,
    input  logic                   cmp_room_i,
    input  logic                   cmp_room_next_i,
    input  logic                   cmp_atom_room_next_i,
    input  logic    [SkewCntW-1:0] cmp_skew_count_i,
    input  logic    [SkewCntW-1:0] cmp_skew_total_i,
    output logic                   cmp_rd_valid_o,
    output cmp_rd_t                cmp_rd_o,
    input  logic                   cmp_rd_ready_i,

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
    input  logic    io_dw_ready_next_i,
    input  logic    io_atom_ready_next_i,
    input  logic    io_rsp_valid_i,
    input  io_rsp_t io_rsp_i,
    output logic    io_rsp_ready_o,

    // decode and firewall errors
    output err_evt_t err_o
);

  localparam int unsigned RdEntries = 8;
  localparam int unsigned WrEntries = 8;
  localparam int unsigned BeatW = 9;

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

  // discard count of the pair
  disc_cnt_t disc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disc_q <= '0;
    end else if (discard_i) begin
      disc_q <= disc_q + 1'b1;
    end
  end

  logic aw_fifo_valid;
  logic wq_valid;
  logic wq_push;
  logic wq_done;
  logic wq_release;
  logic w_done;
  logic rd_held;

  // retire permission
  // A write, or a read that waits for the limit, holds the core's count while it stands at
  // this port (rule K2). The permission for a count below the limit is used only once the
  // request has stood for two cycles, because that count can be a cycle older than the request.
  logic retire_ok;
  logic retire_next;
  logic copy_next;
  logic held_d;
  logic held_q;
  logic held2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= 1'b0;
      held2_q <= 1'b0;
    end else begin
      held_q  <= held_d;
      held2_q <= held_d && held_q;
    end
  end

  assign held_d = ((axi_req_i.aw_valid || aw_fifo_valid || axi_req_i.w_valid) && !w_done) ||
                  rd_held;
  assign retire_ok = held2_q ? retire_ok_i : retire_any_i;
  assign retire_next = (held_d && held_q) ? retire_ok_next_i : retire_any_next_i;

  // write address queue and the verdicts of the queued and the arriving aw
  core_aw_t   aw_fifo_head;
  logic       aw_pop;
  req_class_e q_cls;
  err_kind_e  q_err;
  axi_resp_e  q_resp;
  logic       q_bad;
  logic       q_known;
  logic       q_shape_ok;
  logic       aw_ready_q;
  logic       aw_ready_d;
  logic       aw_queued_next;
  logic       burst_ok;
  logic       page_cache;

  eb_capture_aw u_aw (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .early_rst_ni   (early_rst_ni),
      .clear_i        (fence_clear_i),
      .clear_next_i   (fence_clear_next_i),
      .permit_next_i  (retire_next || halt_next_i || copy_next),
      .aw_valid_i     (axi_req_i.aw_valid),
      .aw_i           (axi_req_i.aw),
      .aw_ready_o     (aw_ready_q),
      .aw_ready_next_o(aw_ready_d),
      .pop_i          (aw_pop),
      .fw_i           (fw_i),
      .domain_i       (domain_i),
      .queued_o       (aw_fifo_valid),
      .queued_next_o  (aw_queued_next),
      .head_o         (aw_fifo_head),
      .head_burst_ok_o(q_shape_ok),
      .known_o        (q_known),
      .cls_o          (q_cls),
      .err_o          (q_err),
      .resp_o         (q_resp),
      .burst_ok_o     (burst_ok),
      .page_cache_o   (page_cache)
  );

  assign axi_rsp_o.aw_ready = aw_ready_q;
  // a head whose verdict is not yet known is treated like an arriving aw, for which the compare
  // alone stands
  assign q_bad = q_known && ((q_err != ErrNone) || (q_cls != ClsCache));

  // write head, queued or arriving
  logic     arriving;
  logic     head_present;
  core_aw_t aw_head;
  logic     head_err;
  logic     head_returns;
  logic     epoch_hit;
  logic     queued_line;
  logic     arriving_line;
  logic     line_hit;
  logic     plain_hit;

  assign arriving = !aw_fifo_valid && axi_req_i.aw_valid && aw_ready_q;
  assign head_present = aw_fifo_valid || arriving;
  assign aw_head = aw_fifo_valid ? aw_fifo_head : axi_req_i.aw;
  assign head_err = aw_fifo_valid ? !q_shape_ok : !burst_ok;
  // an atomic that returns a value (AWATOP[5] set) also owes an r beat
  assign head_returns = aw_fifo_valid && aw_fifo_head.user[AtopW-1];

  // the compare of w ready: the line and epoch of the store buffer port, no atomic, no exclusive
  assign epoch_hit = epoch_i == sb_wr_epoch_i;
  assign queued_line = aw_fifo_head.addr[AddrW-1:LineOffW] == sb_wr_line_i;
  assign arriving_line = axi_req_i.aw.addr[AddrW-1:LineOffW] == sb_wr_line_i;
  assign line_hit = (aw_fifo_valid ? queued_line : arriving_line) && epoch_hit;
  assign plain_hit = head_present && line_hit && (aw_head.user == '0) && !aw_head.lock;

  // ready registers
  // Whether this cycle pushes or allocates depends on w valid, so room for two is required
  // whenever this cycle may accept a beat.
  logic [7:0] beat_q;
  logic       perm_q;
  logic       take_q;
  logic       perm_d;
  logic       take_d;
  logic       may_accept;
  logic       may_pop;
  logic       head_stays;
  logic       cmp_room;
  logic       wr_room;
  logic       wr_room1;
  logic       wr_room2;
  logic       wr_room3;
  logic       rd_room;
  logic       rd_room2;
  logic       front_next;
  logic       store_hold;
  logic       dev_ending;
  logic       dev_ok;
  logic       atom_ok;
  logic       take_rest;
  logic       take_atom;
  logic       chk_room;
  logic       chk_total_room;
  logic       copy_q;

  logic       queued_hit;
  logic       retire_stay;
  logic       front_stay;

  // exact while the head is queued, since w ready then depends on registers alone
  assign queued_hit = queued_line && epoch_hit && (aw_fifo_head.user == '0) && !aw_fifo_head.lock;
  assign may_accept = take_q || (perm_q && (Checker || !aw_fifo_valid || queued_hit));

  // A head that stays holds the count in any case. The take register uses these forms so that
  // the arriving aw, whose line compare feeds w ready, reaches it through no logic.
  assign retire_stay = held_q ? retire_ok_next_i : retire_any_next_i;
  assign front_stay = front_clear_i && held_q;

  assign may_pop = (beat_q == aw_fifo_head.len) && may_accept;
  assign head_stays = aw_fifo_valid && !may_pop;
  assign cmp_room = may_accept ? cmp_room_next_i : cmp_room_i;
  assign wr_room = may_accept ? wr_room2 : wr_room1;
  assign front_next = front_clear_next_i && held_d && held_q;

  // a cacheable store at the first beat waits for the first instruction of its epoch after a
  // device write of the same epoch, which may end in this cycle
  assign dev_ending = take_q && aw_fifo_valid && (q_cls == ClsDevice) &&
                      (beat_q == aw_fifo_head.len);
  assign store_hold = (store_close_i || dev_ending) && !front_next && ((beat_q == '0) || may_pop);

  // i/o unit terms of the take register, the atomic's without the i/o unit's readiness
  assign dev_ok = (q_cls == ClsDevice) && io_dw_ready_next_i;
  assign atom_ok = ((q_cls == ClsAtomPriv) || (q_cls == ClsAtomShared)) &&
                   (!aw_fifo_head.user[AtopW-1] || (rd_room2 && cmp_atom_room_next_i)) &&
                   ((q_cls != ClsAtomShared) || (beat_q != '0) || front_stay);

  // the checker's beat waits a cycle in the w register, so the skew fifo entry it is compared
  // with must outlast the one in the register and one more beat of this cycle
  assign chk_room = 32'(cmp_skew_count_i) >= 32'(wq_push && cmp_wr_ready_i) + 32'(perm_q) + 1;

  // The retire permission counts every entry, so a checker beat of an epoch that its main core
  // has already left still meets the entry of the next epoch and stops the pair on the mismatch.
  assign chk_total_room = 32'(cmp_skew_total_i) >=
                          32'(wq_push && cmp_wr_ready_i) + 32'(perm_q) + 1;

  assign take_rest = head_stays && wr_room &&
                     (halt_next_i || (q_known && retire_stay &&
                                      ((q_err != ErrNone) || (dev_ok && cmp_room))));
  assign take_atom = head_stays && wr_room && q_known && retire_stay && atom_ok && cmp_room;

  // The count holds the checker's own epoch only, so a main copy left for the next beat belongs
  // to a store of that epoch, which is below the checker's issued limit whatever its count.
  // Whether this cycle takes a beat is not known, so a beat that may be taken counts as taken.
  assign copy_next = Checker && issued_next_i && !halt_next_i && chk_room;

  always_comb begin
    perm_d = 1'b0;
    take_d = 1'b0;
    if (!fence_clear_next_i) begin
      if (Checker) begin
        // the checker's beat register sorts its beats itself, so one ready register serves
        perm_d = !(wq_valid && !wq_done) &&
                 ((((retire_next && !halt_next_i && chk_total_room) || copy_next) &&
                   (head_stays || aw_ready_d) &&
                   (may_accept || wq_valid ? wr_room3 : wr_room2) &&
                   !(head_stays && q_known && (q_err != ErrNone))) ||
                  (halt_next_i && aw_queued_next && wr_room3) ||
                  (head_stays && q_known && retire_next && (q_err != ErrNone) && wr_room3));
      end else begin
        // The store buffer's next port follows the head request of this cycle, which an
        // arriving aw can raise, and the atomic's readiness follows that port. Both gate
        // their register last.
        perm_d = retire_next && !halt_next_i && cmp_room && wr_room && !store_hold &&
                 !(head_stays && q_bad) && sb_wr_ready_next_i;
        // A halted pair drops every write. A write whose aw arrives in this cycle, or that is
        // behind a head that may leave, is taken a cycle later, to keep the arriving aw off
        // this register.
        take_d = take_rest || (take_atom && io_atom_ready_next_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge early_rst_ni) begin
    if (!early_rst_ni) begin
      perm_q <= 1'b0;
      take_q <= 1'b0;
      copy_q <= 1'b0;
    end else begin
      perm_q <= perm_d;
      take_q <= take_d;
      copy_q <= copy_next && !fence_clear_next_i;
    end
  end

  // w ready
  logic w_fire;
  logic w_last;
  logic w_err;
  logic w_halted;

  assign axi_rsp_o.w_ready = take_q || (perm_q && (Checker || plain_hit));
  assign w_fire = axi_req_i.w_valid && axi_rsp_o.w_ready;
  assign w_last = (beat_q == aw_head.len);
  assign w_err = take_q ? (q_err != ErrNone) : head_err;
  assign w_halted = halt_i;
  assign w_done = w_fire && w_last;
  assign aw_pop = w_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (fence_clear_i) begin
      beat_q <= '0;
    end else if (w_fire) begin
      beat_q <= w_last ? '0 : beat_q + 1'b1;
    end
  end

  // beat address inside the line, wrap keeps the upper beat bits of the start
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

  addr_t beat_addr;

  assign beat_addr = beat_address(aw_head.addr, aw_head.burst, aw_head.len[BeatIdxW-1:0], beat_q);

  // main beat destinations
  logic to_sb;
  logic to_io;
  logic io_head;
  logic io_present;

  assign to_sb = !Checker && w_fire && !take_q && !w_err && !w_halted;
  assign to_io = !Checker && w_fire && take_q && !w_err && !w_halted;
  assign io_head = !Checker && q_known && (q_err == ErrNone) && (q_cls != ClsCache);

  assign sb_wr_valid_o = to_sb;
  assign sb_wr_o = '{
          addr: beat_addr,
          data: axi_req_i.w.data,
          strb: axi_req_i.w.strb,
          epoch: epoch_i
      };

  // head request for a new line, from an arriving aw only when its page is known
  logic head_cache;
  logic head_front;
  logic head_open;

  logic arrived_cache;
  logic arrived_cache_q;

  // an aw that arrived with a known page keeps its request up in its first cycle in the queue,
  // before its own verdict is registered, so that a held result is not lost
  assign arrived_cache = arriving && page_cache;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_cache_q <= 1'b0;
    end else begin
      arrived_cache_q <= arrived_cache;
    end
  end

  assign head_cache = aw_fifo_valid ? (q_known ? !q_bad : arrived_cache_q) : arrived_cache;
  assign head_front = store_close_i && (beat_q == '0) && !(held2_q && front_clear_i);
  assign head_open = !Checker && !halt_i && retire_ok && wr_room1 && !fence_clear_i && !head_front;

  // queued and arriving heads apart, so the arriving aw meets only its compares
  assign sb_head_valid_o = head_open &&
                           (aw_fifo_valid ? (q_known ? !q_bad : arrived_cache_q) &&
                                            !(sb_wr_ready_i && epoch_hit && queued_line) :
                                            arrived_cache &&
                                            !(sb_wr_ready_i && epoch_hit && arriving_line));
  assign sb_head_o = '{addr: beat_addr, epoch: epoch_i};
  assign sb_wait_o = !Checker && axi_req_i.w_valid && head_cache && !halt_i && !w_fire;

  // the store buffer allocates only while a write may retire, from registered state alone
  assign sb_perm_o = !Checker && retire_ok && !halt_i && !fence_clear_i &&
                     (!store_close_i || (held2_q && front_clear_i));

  // i/o requests
  // An atomic is shown to the i/o unit before it can be accepted, so that the unit starts its
  // read, but never in a cycle in which the unit would accept it untaken.
  io_kind_e w_io_kind;
  logic     io_wait;

  always_comb begin
    if (q_cls == ClsDevice) begin
      w_io_kind = IoDevWrite;
    end else if (aw_fifo_head.user == '0) begin
      w_io_kind = IoExclWrite;
    end else if (q_cls == ClsAtomShared) begin
      w_io_kind = IoAtomShared;
    end else begin
      w_io_kind = IoAtomPriv;
    end
  end

  assign io_wait = (beat_q == '0) && (q_cls == ClsAtomShared) && !(held2_q && front_clear_i);
  assign io_present = io_head && axi_req_i.w_valid && !halt_i && retire_ok && !io_wait &&
                      (take_q || (!io_req_ready_i && cmp_wr_ready_i && wr_room1 &&
                                  (!aw_fifo_head.user[AtopW-1] || rd_room)));

  // reads share the i/o port, and the write head takes it first
  logic    rd_io_valid;
  io_req_t rd_io_req;

  always_comb begin
    if (io_head) begin
      io_req_valid_o  = io_present;
      io_req_o        = '0;
      io_req_o.epoch  = epoch_i;
      io_req_o.gen    = gen_q;
      io_req_o.kind   = w_io_kind;
      io_req_o.id     = aw_fifo_head.id;
      io_req_o.addr   = beat_addr;
      io_req_o.len    = aw_fifo_head.len;
      io_req_o.size   = aw_fifo_head.size;
      io_req_o.burst  = aw_fifo_head.burst;
      io_req_o.atop   = aw_fifo_head.user;
      io_req_o.shared = (q_cls == ClsAtomShared);
      io_req_o.data   = axi_req_i.w.data;
      io_req_o.strb   = axi_req_i.w.strb;
      io_req_o.last   = (beat_q == aw_fifo_head.len);
    end else begin
      io_req_valid_o = rd_io_valid;
      io_req_o       = rd_io_req;
    end
  end

  // checker beats wait in a register that carries the pair's discard count
  logic      wq_last;
  logic      wq_drop;
  logic      wq_returns;
  core_id_t  wq_id;
  axi_resp_e wq_resp;
  err_kind_e wq_err;
  addr_t     wq_addr;
  cmp_wr_t   wq_beat;

  if (Checker) begin : g_wreg
    eb_capture_wreg u_wreg (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clear_i   (fence_clear_i),
        .disc_cnt_i(disc_q),
        .discard_i (discard_i),
        .halt_i    (halt_i),
        .fw_i      (fw_i),
        .domain_i  (domain_i),
        .take_i    (w_fire),
        .drop_i    (w_halted),
        .last_i    (w_last),
        .aw_i      (aw_head),
        .addr_i    (beat_addr),
        .w_i       (axi_req_i.w),
        .epoch_i   (epoch_i),
        .valid_o   (wq_valid),
        .push_o    (wq_push),
        .beat_o    (wq_beat),
        .ready_i   (cmp_wr_ready_i),
        .done_o    (wq_done),
        .release_o (wq_release),
        .last_o    (wq_last),
        .drop_o    (wq_drop),
        .returns_o (wq_returns),
        .id_o      (wq_id),
        .resp_o    (wq_resp),
        .err_o     (wq_err),
        .err_addr_o(wq_addr)
    );
  end else begin : g_no_wreg
    assign wq_valid = 1'b0;
    assign wq_push = 1'b0;
    assign wq_beat = '0;
    assign wq_done = 1'b0;
    assign wq_release = 1'b0;
    assign wq_last = 1'b0;
    assign wq_drop = 1'b0;
    assign wq_returns = 1'b0;
    assign wq_id = '0;
    assign wq_resp = RespOkay;
    assign wq_err = ErrNone;
    assign wq_addr = '0;
  end

  // write wait for the stall count
  // Registered to keep w valid off the compare unit's count, which sees each cycle a cycle late.
  // A checker write waits from its queued aw on; a main-core write waits for the block only while
  // its beat is presented and not taken, since a queued aw alone waits for the core's own beat.
  logic wr_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_wait_q <= 1'b0;
    end else begin
      wr_wait_q <= !halt_i && (axi_req_i.w_valid || (Checker && aw_fifo_valid)) && !w_fire;
    end
  end

  assign cmp_wr_wait_o = wr_wait_q;

  always_comb begin
    if (Checker) begin
      cmp_wr_valid_o = wq_push;
      cmp_wr_o = wq_beat;
    end else begin
      cmp_wr_valid_o = to_sb || to_io;
      cmp_wr_o = '{
          addr: beat_addr,
          data: axi_req_i.w.data,
          strb: axi_req_i.w.strb,
          attr: '{
              cls: take_q ? q_cls : ClsCache,
              atop: aw_head.user,
              lock: aw_head.lock,
              cache: aw_head.cache,
              prot: aw_head.prot,
              size: aw_head.size,
              burst: aw_head.burst,
              len: aw_head.len
          },
          epoch: epoch_i,
          last: axi_req_i.w.last
      };
    end
  end

  // every write waits in the tracker for its b, answered here or from outside
  logic      wr_alloc;
  core_id_t  wr_alloc_id;
  rsp_dest_e wr_alloc_dest;
  axi_resp_e wr_alloc_resp;
  logic      w_rd_alloc;
  core_id_t  w_rd_id;
  rsp_dest_e w_rd_dest;
  axi_resp_e w_rd_resp;
  logic      w_ok_last;

  always_comb begin
    wr_alloc_dest = DestLocal;
    wr_alloc_resp = RespOkay;
    w_rd_dest = DestLocal;
    w_rd_resp = RespOkay;
    if (Checker) begin
      wr_alloc = wq_release && wq_last;
      wr_alloc_id = wq_id;
      w_rd_alloc = wq_release && wq_last && wq_returns;
      w_rd_id = wq_id;
      if (!wq_drop) begin
        if (wq_err != ErrNone) begin
          wr_alloc_resp = wq_resp;
          w_rd_resp = wq_resp;
        end else begin
          wr_alloc_dest = DestCmp;
          w_rd_dest = DestCmp;
        end
      end
    end else begin
      wr_alloc = w_done;
      wr_alloc_id = aw_head.id;
      w_rd_alloc = w_done && head_returns;
      w_rd_id = aw_head.id;
      if (!w_halted) begin
        if (w_err) begin
          wr_alloc_resp = take_q ? q_resp : RespSlvErr;
          w_rd_resp = wr_alloc_resp;
        end else if (to_io) begin
          wr_alloc_dest = DestIo;
          w_rd_dest = DestIo;
        end
      end
    end
  end

  assign w_ok_last = Checker ? (wq_release && wq_last && !wq_drop && (wq_err == ErrNone)) :
                               (w_done && !w_halted && !w_err);

  // the margin close of a device write leaves from a register, a cycle after the last beat
  logic close_margin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_margin_q <= 1'b0;
    end else begin
      close_margin_q <= !Checker && to_io && w_last && (q_cls == ClsDevice) && !halt_i;
    end
  end

  assign close_margin_o = close_margin_q && !halt_i;

  // error record of a refused write, made when its last beat is taken
  err_evt_t  w_evt_q;
  err_evt_t  rd_evt;
  logic      w_evt;
  err_kind_e w_evt_kind;
  addr_t     w_evt_addr;

  assign w_evt = Checker ? (wq_release && wq_last && !wq_drop && (wq_err != ErrNone)) :
                           (w_done && !w_halted && w_err);
  assign w_evt_kind = Checker ? wq_err : (take_q ? q_err : ErrBurst);
  assign w_evt_addr = Checker ? wq_addr : aw_head.addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_evt_q <= '0;
    end else begin
      w_evt_q <= '0;
      if (w_evt && !halt_i) begin
        w_evt_q.valid <= 1'b1;
        w_evt_q.kind  <= w_evt_kind;
        w_evt_q.pair  <= Pair;
        w_evt_q.addr  <= w_evt_addr;
      end
    end
  end

  assign err_o = w_evt_q.valid ? w_evt_q : rd_evt;

  // reads
  logic                  rd_alloc;
  logic                  ar_alloc;
  logic                  ar_sent;
  rsp_dest_e             ar_dest;
  core_id_t              ar_id;
  logic      [BeatW-1:0] ar_beats;
  axi_resp_e             ar_resp;
  logic                  ar_head_valid;
  logic                  ar_close;
  logic                  rd_yield;

  // the read tracker takes one entry a cycle, so reads wait while an atomic that returns a value
  // stands at the write head
  assign rd_yield = Checker ? (wq_valid && wq_returns) : head_returns;

  eb_capture_rd #(
      .Pair   (Pair),
      .Checker(Checker)
  ) u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .early_rst_ni   (early_rst_ni),
      .clear_i        (fence_clear_i),
      .clear_next_i   (fence_clear_next_i),
      .ar_valid_i     (axi_req_i.ar_valid),
      .ar_i           (axi_req_i.ar),
      .ar_ready_o     (axi_rsp_o.ar_ready),
      .fw_i           (fw_i),
      .domain_i       (domain_i),
      .epoch_i        (epoch_i),
      .gen_i          (gen_q),
      .halt_i         (halt_i),
      .retire_ok_i    (retire_ok),
      .front_clear_i  (held2_q && front_clear_i),
      .io_busy_i      (io_head),
      .yield_i        (rd_yield),
      .rd_room_i      (rd_room),
      .fwd_req_valid_o(fwd_req_valid_o),
      .fwd_req_o      (fwd_req_o),
      .fwd_req_ready_i(fwd_req_ready_i),
      .cmp_rd_valid_o (cmp_rd_valid_o),
      .cmp_rd_o       (cmp_rd_o),
      .cmp_rd_ready_i (cmp_rd_ready_i),
      .io_req_valid_o (rd_io_valid),
      .io_req_o       (rd_io_req),
      .io_req_ready_i (io_req_ready_i),
      .alloc_o        (ar_alloc),
      .sent_o         (ar_sent),
      .alloc_dest_o   (ar_dest),
      .alloc_id_o     (ar_id),
      .alloc_beats_o  (ar_beats),
      .alloc_resp_o   (ar_resp),
      .head_valid_o   (ar_head_valid),
      .held_o         (rd_held),
      .close_front_o  (ar_close),
      .behind_o       (read_behind_o),
      .err_o          (rd_evt),
      .err_taken_i    (!w_evt_q.valid)
  );

  assign rd_alloc = ar_alloc || w_rd_alloc;

  // closes in front
  // a shared atomic and, after a device write of the epoch, the next cacheable store leave only
  // at the first instruction of an epoch; the close is raised from the queued head, so a held
  // write that came in this cycle raises it one cycle later
  logic w_front_held;

  assign w_front_held = !Checker && q_known && (q_err == ErrNone) && (beat_q == '0) &&
                        !(held2_q && front_clear_i) &&
                        ((q_cls == ClsAtomShared) || (store_close_i && (q_cls == ClsCache)));
  assign close_front_o = !halt_i && (ar_close || w_front_held);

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
      if (w_ok_last) begin
        wr_seq_q <= wr_seq_q + 1'b1;
      end
    end
  end

  logic rsp_idle;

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
      .rd_alloc_id_i      (w_rd_alloc ? w_rd_id : ar_id),
      .rd_alloc_dest_i    (w_rd_alloc ? w_rd_dest : ar_dest),
      .rd_alloc_seq_i     (w_rd_alloc ? wr_seq_q : rd_seq_q),
      .rd_alloc_by_write_i(w_rd_alloc),
      .rd_alloc_beats_i   (w_rd_alloc ? BeatW'(1) : ar_beats),
      .rd_alloc_resp_i    (w_rd_alloc ? w_rd_resp : ar_resp),
      .rd_room_o          (rd_room),
      .rd_room2_o         (rd_room2),
      .wr_alloc_i         (wr_alloc),
      .wr_alloc_id_i      (wr_alloc_id),
      .wr_alloc_dest_i    (wr_alloc_dest),
      .wr_alloc_seq_i     (wr_seq_q),
      .wr_alloc_resp_i    (wr_alloc_resp),
      .wr_room_o          (wr_room1),
      .wr_room2_o         (wr_room2),
      .wr_room3_o         (wr_room3),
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

  assign idle_o = !head_present && !wq_valid && !ar_head_valid && rsp_idle;

  // core side handshakes
  `EB_ASSERT(a_w_stable,
             axi_req_i.w_valid && !axi_rsp_o.w_ready && !halt_i |=> axi_req_i.w_valid && $stable
             (axi_req_i.w))
  `EB_ASSERT(a_aw_ready_permitted, aw_ready_q |-> retire_ok || halt_i || copy_q)
  `EB_ASSERT(a_wr_wait_held,
             axi_req_i.w_valid && !axi_rsp_o.w_ready && !halt_i |=> cmp_wr_wait_o)
  if (!Checker) begin : g_main_wait
    `EB_ASSERT(a_wr_wait_main_beat, !axi_req_i.w_valid |=> !cmp_wr_wait_o)
  end

  // promises of the ready registers
  `EB_ASSERT(a_w_after_aw, w_fire |-> head_present)
  `EB_ASSERT(a_take_queued, take_q |-> aw_fifo_valid)
  `EB_ASSERT(a_sb_taken, sb_wr_valid_o |-> sb_wr_ready_i && line_hit)
  `EB_ASSERT(a_cmp_taken, cmp_wr_valid_o |-> cmp_wr_ready_i || Checker)
  `EB_ASSERT(a_io_taken, to_io |-> io_req_valid_o && io_req_ready_i)
  `EB_ASSERT(a_io_not_untaken, io_req_valid_o && io_head && io_req_ready_i |-> w_fire)
  `EB_ASSERT(a_wr_tracker, wr_alloc |-> wr_room1)
  `EB_ASSERT(a_rd_tracker, rd_alloc |-> rd_room)
  `EB_ASSERT(a_one_read_alloc, !(ar_alloc && w_rd_alloc))
  `EB_ASSERT(a_plain_only, w_fire && !take_q && !Checker |-> (aw_head.user == '0) && !aw_head.lock)
  `EB_ASSERT(a_retire_permitted, w_fire && !halt_i |-> retire_ok || copy_q)
  // a checker beat is taken only while the main copy of it and of the beat in the w register
  // are held, unless the write is refused and answered here
  `EB_ASSERT(a_chk_copy_held,
             w_fire && !halt_i && !discard_i && !(aw_fifo_valid && q_known && (q_err != ErrNone))
             |-> !Checker || (32'(cmp_skew_total_i) >= 32'(wq_push) + 1))
  // and a beat on the issued limit alone finds them in its own epoch
  `EB_ASSERT(a_chk_copy_epoch,
             w_fire && !halt_i && !discard_i && copy_q && !retire_ok &&
             !(aw_fifo_valid && q_known && (q_err != ErrNone))
             |-> !Checker || (32'(cmp_skew_count_i) >= 32'(wq_push) + 1))
  `EB_ASSERT(
      a_halt_no_dispatch,
      halt_i |-> !sb_wr_valid_o && !sb_head_valid_o && !to_io && !fwd_req_valid_o && !cmp_rd_valid_o)

endmodule
