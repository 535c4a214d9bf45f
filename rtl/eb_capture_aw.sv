`include "eb_assert.svh"

module eb_capture_aw
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic early_rst_ni,
    input logic clear_i,
    input logic clear_next_i,
    input logic permit_next_i,

    input  logic     aw_valid_i,
    input  core_aw_t aw_i,
    output logic     aw_ready_o,
    output logic     aw_ready_next_o,
    input  logic     pop_i,

    input fw_table_t fw_i,
    input domain_t   domain_i,

    // queued head, its burst shape, and its verdict once it has stood a cycle
    output logic       queued_o,
    output logic       queued_next_o,
    output core_aw_t   head_o,
    output logic       head_burst_ok_o,
    output logic       known_o,
    output req_class_e cls_o,
    output err_kind_e  err_o,
    output axi_resp_e  resp_o,

    // arriving aw, known only by its burst shape and its page
    output logic burst_ok_o,
    output logic page_cache_o
);

  // the queue holds each aw as it came
  logic ready_q;
  logic fire;
  logic full;
  logic full_next;
  logic queued;

  assign fire = aw_valid_i && ready_q;

  eb_capture_queue #(
      .Width($bits(core_aw_t))
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (clear_i),
      .push_i      (fire && !(!queued && pop_i)),
      .push_data_i (aw_i),
      .full_o      (full),
      .full_next_o (full_next),
      .head_valid_o(queued),
      .head_o      (head_o),
      .pop_i       (pop_i && queued)
  );

  always_ff @(posedge clk_i or negedge early_rst_ni) begin
    if (!early_rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= aw_ready_next_o;
    end
  end

  assign aw_ready_next_o = !full_next && permit_next_i && !clear_next_i;

  assign aw_ready_o = ready_q;
  assign queued_o = queued;
  assign queued_next_o = (pop_i && queued) ? (full || fire) : (queued || (fire && !pop_i));

  // the verdict of the head is registered, so the firewall table reaches no decision of the cycle
  req_class_e cls;
  err_kind_e  err;
  axi_resp_e  resp;
  logic       known_q;
  logic       head_change;

  // verilator lint_off PINCONNECTEMPTY
  eb_capture_class u_head_class (
      .addr_i    (head_o.addr),
      .len_i     (head_o.len),
      .size_i    (head_o.size),
      .burst_i   (head_o.burst),
      .atomic_i  (head_o.lock || (head_o.user != '0)),
      .fw_i      (fw_i),
      .domain_i  (domain_i),
      .cls_o     (cls),
      .err_o     (err),
      .resp_o    (resp),
      .burst_ok_o(head_burst_ok_o),
      .device_o  (),
      .shared_o  ()
  );

  assign head_change = (pop_i && queued) || (fire && !queued);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= 1'b0;
      cls_o   <= ClsCache;
      err_o   <= ErrNone;
      resp_o  <= RespOkay;
    end else begin
      known_q <= queued && !head_change && !clear_i;
      cls_o   <= cls;
      err_o   <= err;
      resp_o  <= resp;
    end
  end

  assign known_o = known_q && queued;

  // the region outputs of this instance are left unused and trimmed
  logic atomic;

  // verilator lint_off PINCONNECTEMPTY

  assign atomic = aw_i.lock || (aw_i.user != '0);

  eb_capture_class u_shape (
      .addr_i    (aw_i.addr),
      .len_i     (aw_i.len),
      .size_i    (aw_i.size),
      .burst_i   (aw_i.burst),
      .atomic_i  (atomic),
      .fw_i      ('0),
      .domain_i  ('0),
      .cls_o     (),
      .err_o     (),
      .resp_o    (),
      .burst_ok_o(burst_ok_o),
      .device_o  (),
      .shared_o  ()
  );

  eb_capture_page u_page (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .take_i    (fire),
      .addr_i    (aw_i.addr),
      .atomic_i  (atomic),
      .burst_ok_i(burst_ok_o),
      .fw_i      (fw_i),
      .domain_i  (domain_i),
      .cache_o   (page_cache_o)
  );
  // verilator lint_on PINCONNECTEMPTY

  `EB_ASSERT(ReadyRoom_A, ready_q |-> !full && !clear_i)
  `EB_ASSERT(AwStable_A, aw_valid_i && !ready_q |=> aw_valid_i && $stable(aw_i))

endmodule
