`include "eb_assert.svh"

module eb_capture_rd
  import eb_pkg::*;
#(
    parameter pair_t Pair    = '0,
    parameter bit    Checker = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic early_rst_ni,
    input logic clear_i,
    input logic clear_next_i,

    input  logic     ar_valid_i,
    input  core_ar_t ar_i,
    output logic     ar_ready_o,

    input fw_table_t fw_i,
    input domain_t   domain_i,
    input epoch_t    epoch_i,
    input logic      gen_i,
    input logic      halt_i,
    input logic      retire_ok_i,
    input logic      front_clear_i,

    // the write side holds the i/o port or the read tracker
    input logic io_busy_i,
    input logic yield_i,
    input logic rd_room_i,

    output logic    fwd_req_valid_o,
    output rd_req_t fwd_req_o,
    input  logic    fwd_req_ready_i,

    output logic    cmp_rd_valid_o,
    output cmp_rd_t cmp_rd_o,
    input  logic    cmp_rd_ready_i,

    output logic    io_req_valid_o,
    output io_req_t io_req_o,
    input  logic    io_req_ready_i,

    // entry for the read tracker
    output logic            alloc_o,
    output logic            sent_o,
    output rsp_dest_e       alloc_dest_o,
    output core_id_t        alloc_id_o,
    output logic      [8:0] alloc_beats_o,
    output axi_resp_e       alloc_resp_o,

    output logic     head_valid_o,
    output logic     held_o,
    output logic     close_front_o,
    output logic     behind_o,
    output err_evt_t err_o,
    input  logic     err_taken_i
);

  // the queue holds the ar as it came, and the head is classified from its register
  logic     ar_ready_q;
  logic     ar_fire;
  logic     full;
  logic     full_next;
  logic     head_valid;
  core_ar_t head;
  logic     pop;

  assign ar_fire = ar_valid_i && ar_ready_q;

  eb_capture_queue #(
      .Width($bits(core_ar_t))
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (clear_i),
      .push_i      (ar_fire),
      .push_data_i (ar_i),
      .full_o      (full),
      .full_next_o (full_next),
      .head_valid_o(head_valid),
      .head_o      (head),
      .pop_i       (pop)
  );

  always_ff @(posedge clk_i or negedge early_rst_ni) begin
    if (!early_rst_ni) begin
      ar_ready_q <= 1'b0;
    end else begin
      ar_ready_q <= !full_next && !clear_next_i;
    end
  end

  assign ar_ready_o = ar_ready_q;

  // head classification
  req_class_e cls;
  err_kind_e  err;
  axi_resp_e  resp;

  // verilator lint_off PINCONNECTEMPTY
  eb_capture_class u_class (
      .addr_i    (head.addr),
      .len_i     (head.len),
      .size_i    (head.size),
      .burst_i   (head.burst),
      .atomic_i  (head.lock),
      .fw_i      (fw_i),
      .domain_i  (domain_i),
      .cls_o     (cls),
      .err_o     (err),
      .resp_o    (resp),
      .burst_ok_o(),
      .device_o  (),
      .shared_o  ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // dispatch
  logic head_err;
  logic cache;
  logic front;
  logic front_wait;
  logic live;
  logic io_valid;
  logic sent;
  logic drop;
  logic evt_pend;

  assign head_err = head_valid && (err != ErrNone);
  assign cache = (cls == ClsCache);
  assign front = !Checker && !head_err && ((cls == ClsDevice) || (cls == ClsAtomShared));
  assign front_wait = front && !front_clear_i;
  assign live = head_valid && !halt_i && !head_err && rd_room_i && !front_wait && !yield_i &&
                (cache || (retire_ok_i && !io_busy_i));

  assign fwd_req_valid_o = !Checker && live && cache && cmp_rd_ready_i;
  assign fwd_req_o = '{
          id: head.id,
          addr: head.addr,
          len: head.len,
          size: head.size,
          burst: head.burst,
          epoch: epoch_i,
          gen: gen_i
      };

  always_comb begin
    cmp_rd_valid_o = 1'b0;
    if (live) begin
      if (Checker) begin
        cmp_rd_valid_o = 1'b1;
      end else if (cache) begin
        cmp_rd_valid_o = fwd_req_ready_i;
      end else begin
        cmp_rd_valid_o = io_req_ready_i;
      end
    end
  end

  assign cmp_rd_o = '{
          id: head.id,
          addr: head.addr,
          attr: '{
              cls: cls,
              atop: '0,
              lock: head.lock,
              cache: head.cache,
              prot: head.prot,
              size: head.size,
              burst: head.burst,
              len: head.len
          },
          epoch: epoch_i
      };

  assign io_valid = !Checker && live && !cache && cmp_rd_ready_i;

  always_comb begin
    io_req_o        = '0;
    io_req_o.epoch  = epoch_i;
    io_req_o.gen    = gen_i;
    io_req_o.kind   = (cls == ClsDevice) ? IoDevRead : IoExclRead;
    io_req_o.id     = head.id;
    io_req_o.addr   = head.addr;
    io_req_o.len    = head.len;
    io_req_o.size   = head.size;
    io_req_o.burst  = head.burst;
    io_req_o.shared = (cls == ClsAtomShared);
    io_req_o.last   = 1'b1;
  end

  assign io_req_valid_o = io_valid;

  // a refused read waits while the record of the one before it is still pending
  assign sent = cmp_rd_valid_o && cmp_rd_ready_i;
  assign drop = head_valid && rd_room_i && !yield_i && (halt_i || (head_err && !evt_pend));
  assign pop = sent || drop;

  assign alloc_o = pop;
  assign sent_o = sent;
  assign alloc_id_o = head.id;
  assign alloc_beats_o = 9'(head.len) + 9'd1;
  assign alloc_resp_o = halt_i ? RespOkay : resp;

  always_comb begin
    alloc_dest_o = DestLocal;
    if (sent) begin
      if (Checker) begin
        alloc_dest_o = DestCmp;
      end else if (cache) begin
        alloc_dest_o = DestFwd;
      end else begin
        alloc_dest_o = DestIo;
      end
    end
  end

  // error record of a refused read
  err_evt_t evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else if (drop && !halt_i) begin
      evt_q <= '{valid: 1'b1, kind: err, pair: Pair, addr: head.addr, default: '0};
    end else if (err_taken_i) begin
      evt_q <= '0;
    end
  end

  assign evt_pend = evt_q.valid && !err_taken_i;
  assign err_o = evt_q;

  assign head_valid_o = head_valid;
  assign held_o = head_valid && !cache && !head_err;
  assign close_front_o = !halt_i && head_valid && front_wait;
  // a later read presented or queued behind a device read or shared atomic at the head, which
  // the core may present as soon as the held read is queued (rule K1)
  assign behind_o = head_valid && !head_err && ((cls == ClsDevice) || (cls == ClsAtomShared)) &&
                    (full || ar_valid_i);

  `EB_ASSERT(ReadyRoom_A, ar_ready_q |-> !full && !clear_i)
  `EB_ASSERT(ArStable_A, ar_valid_i && !ar_ready_q |=> ar_valid_i && $stable(ar_i))
  `EB_ASSERT(FrontRead_A, sent && front |-> front_clear_i)
  `EB_ASSERT(NoDispatchHalted_A, halt_i |-> !cmp_rd_valid_o && !fwd_req_valid_o && !io_req_valid_o)

endmodule
