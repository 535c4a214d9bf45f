`include "eb_assert.svh"

module eb_capture_wreg
  import eb_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      clear_i,
    input disc_cnt_t disc_cnt_i,
    input logic      discard_i,
    input logic      halt_i,

    input fw_table_t fw_i,
    input domain_t   domain_i,

    // a beat taken from the core with its aw, and whether it is dropped and answered
    input logic     take_i,
    input logic     drop_i,
    input logic     last_i,
    input core_aw_t aw_i,
    input addr_t    addr_i,
    input axi_w_t   w_i,
    input epoch_t   epoch_i,

    // the beat towards compare, and its end
    output logic      valid_o,
    output logic      push_o,
    output cmp_wr_t   beat_o,
    input  logic      ready_i,
    output logic      done_o,
    output logic      release_o,
    output logic      last_o,
    output logic      drop_o,
    output logic      returns_o,
    output core_id_t  id_o,
    output axi_resp_e resp_o,
    output err_kind_e err_o,
    output addr_t     err_addr_o
);

  typedef struct packed {
    logic      valid;
    logic      drop;
    logic      last;
    disc_cnt_t cnt;
    core_aw_t  aw;
    addr_t     addr;
    axi_w_t    w;
    epoch_t    epoch;
  } wreg_t;

  wreg_t wreg_q;

  // classification from the register
  req_class_e cls;
  err_kind_e err;
  axi_resp_e resp;

  // verilator lint_off PINCONNECTEMPTY
  eb_capture_class u_class (
      .addr_i    (wreg_q.aw.addr),
      .len_i     (wreg_q.aw.len),
      .size_i    (wreg_q.aw.size),
      .burst_i   (wreg_q.aw.burst),
      .atomic_i  (wreg_q.aw.lock || (wreg_q.aw.user != '0)),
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

  // a beat from before a discard of the pair never reaches compare, and is answered like a beat
  // taken during the halt
  logic fresh;
  logic drop;

  assign fresh = (wreg_q.cnt == disc_cnt_i) && !discard_i;
  assign drop = wreg_q.drop || halt_i || !fresh;
  assign push_o = wreg_q.valid && !drop && (err == ErrNone);
  assign done_o = wreg_q.valid && (!push_o || ready_i);

  // Compare stops on a mismatch without warning, so a beat can be taken while the register still
  // holds one that compare refused. The held beat is released to the tracker then, because the
  // halt that follows the mismatch must still answer its write.
  assign release_o = wreg_q.valid && (done_o || take_i);
  assign valid_o = wreg_q.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wreg_q <= '0;
    end else if (clear_i) begin
      wreg_q <= '0;
    end else if (take_i) begin
      wreg_q <= '{
          valid: 1'b1,
          drop: drop_i,
          last: last_i,
          cnt: disc_cnt_i,
          aw: aw_i,
          addr: addr_i,
          w: w_i,
          epoch: epoch_i
      };
    end else if (done_o) begin
      wreg_q.valid <= 1'b0;
    end
  end

  assign beat_o = '{
          addr: wreg_q.addr,
          data: wreg_q.w.data,
          strb: wreg_q.w.strb,
          attr: '{
              cls: cls,
              atop: wreg_q.aw.user,
              lock: wreg_q.aw.lock,
              cache: wreg_q.aw.cache,
              prot: wreg_q.aw.prot,
              size: wreg_q.aw.size,
              burst: wreg_q.aw.burst,
              len: wreg_q.aw.len
          },
          epoch: wreg_q.epoch,
          last: wreg_q.w.last
      };

  assign last_o = wreg_q.last;
  assign drop_o = drop;
  assign returns_o = wreg_q.aw.user[AtopW-1];
  assign id_o = wreg_q.aw.id;
  assign resp_o = resp;
  assign err_o = err;
  assign err_addr_o = wreg_q.aw.addr;

  // compare refuses a beat only once it has stopped on a mismatch, which the discard follows
  `EB_ASSERT(TakeFree_A, take_i && !clear_i && ready_i |-> !wreg_q.valid || done_o)

endmodule
