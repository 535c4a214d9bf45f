`include "eb_assert.svh"

// verilator lint_off SYNCASYNCNET
// the request ready is gated with rst_ni so that nothing is accepted while reset is asserted
module eb_io
  import eb_pkg::*;
#(
    parameter pair_t Pair = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // main core's capture
    input  logic    io_req_valid_i,
    input  io_req_t io_req_i,
    output logic    io_req_ready_o,
    // acceptance in the next cycle, from registers
    output logic    dw_ready_next_o,
    output logic    head_ready_next_o,
    output logic    head_write_next_o,
    output logic    io_rsp_valid_o,
    output io_rsp_t io_rsp_o,
    input  logic    io_rsp_ready_i,

    // state of the pair
    input count_t      retired_i,
    input epoch_t      epoch_i,
    input cmp_status_t cmp_i,
    input epoch_view_t view_i,
    input logic        halt_i,
    input logic        discard_i,
    input logic        fenced_i,
    input line_cnt_t   undrained_i,

    // closes and commit deferral
    output logic   store_close_o,
    output logic   close_front_o,
    output logic   commit_defer_o,
    input  logic   store_i,
    input  epoch_t store_epoch_i,

    // released device writes
    output logic     dwr_valid_o,
    output mwr_req_t dwr_o,
    input  logic     dwr_ready_i,
    input  logic     dwr_rsp_valid_i,
    input  mwr_rsp_t dwr_rsp_i,

    // device reads
    output logic     ird_valid_o,
    output mrd_req_t ird_o,
    input  logic     ird_ready_i,
    input  logic     ird_rsp_valid_i,
    input  mrd_rsp_t ird_rsp_i,
    input  logic     ird_rsp_deny_i,

    // private atomics and exclusives: a read through fwd, ordered with the capture's reads
    output logic    amo_rd_valid_o,
    output rd_req_t amo_rd_o,
    input  logic    amo_rd_ready_i,
    input  logic    cap_rd_fire_i,
    input  logic    rd_rsp_valid_i,
    input  rd_rsp_t rd_rsp_i,
    input  logic    cap_rsp_ready_i,
    output logic    amo_rsp_take_o,
    output logic    cap_rd_hold_o,

    // private atomics and exclusives: the write into the store buffer
    output logic   amo_wr_valid_o,
    output sb_wr_t amo_wr_o,
    input  logic   amo_wr_ready_i,
    output logic   amo_wr_head_o,

    // shared atomics: line lock, reservation and the close behind the access
    output logic       lock_req_o,
    output line_addr_t lock_line_o,
    output logic       lock_release_o,
    input  logic       lock_held_i,
    output logic       res_set_o,
    output line_addr_t res_line_o,
    output logic       res_clear_o,
    input  logic       res_valid_i,
    input  line_addr_t res_line_i,
    output logic       close_after_o,
    output count_t     after_count_o,

    // errors
    input  inj_cfg_t inj_i,
    output logic     inj_done_o,
    output err_evt_t err_o,
    output logic     fatal_o
);

  // request decode
  logic req_dw;
  logic req_head;


  assign req_dw = io_req_valid_i && (io_req_i.kind == IoDevWrite);
  assign req_head = io_req_valid_i && (io_req_i.kind != IoDevWrite);

  // response queue towards capture
  logic    rsp_push_dw;
  logic    rsp_push_head;
  io_rsp_t rsp_head;
  io_rsp_t rsp_in;
  logic    rsp_room;
  logic [$clog2(IoRspDepth+1)-1:0] rsp_count;

  // device writes
  logic dw_mid_q;
  logic dw_ep_valid_q;
  epoch_t dw_ep_q;
  logic [IoHoldCntW-1:0] hold_free;
  logic hold_idle;
  logic hold_has_open;
  logic dw_room;
  logic dw_ready;
  logic dw_accept;
  epoch_t oldest_q;

  assign dw_room = dw_mid_q || (32'(hold_free) >= 32'(io_req_i.len) + 1);
  assign dw_ready = !halt_i && dw_room && (!io_req_i.last || rsp_room);
  assign dw_accept = req_dw && dw_ready;
  // The permission asks for the room that acceptance asks for. A wider test would leave a write
  // that fits neither taken nor refused, and only a refused write closes in front.
  assign dw_ready_next_o = dw_room && (32'(rsp_count) + 2 <= 32'(IoRspDepth));
  assign rsp_push_dw = dw_accept && io_req_i.last;

  eb_io_hold u_hold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(dw_accept),
      .push_beat_i(
      '{
          addr: io_req_i.addr,
          len: io_req_i.len,
          size: io_req_i.size,
          burst: io_req_i.burst,
          data: io_req_i.data,
          strb: io_req_i.strb,
          last: io_req_i.last,
          epoch: io_req_i.epoch
      }
      ),
      .free_o(hold_free),
      .view_i(view_i),
      .discard_i(discard_i),
      .epoch_i(epoch_i),
      .oldest_i(oldest_q),
      .has_open_o(hold_has_open),
      .undrained_i(undrained_i),
      .dwr_valid_o(dwr_valid_o),
      .dwr_o(dwr_o),
      .dwr_ready_i(dwr_ready_i),
      .dwr_rsp_valid_i(dwr_rsp_valid_i),
      .dwr_rsp_i(dwr_rsp_i),
      .idle_o(hold_idle),
      .store_i(store_i),
      .store_epoch_i(store_epoch_i),
      .commit_defer_o(commit_defer_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dw_mid_q      <= 1'b0;
      dw_ep_valid_q <= 1'b0;
      dw_ep_q       <= '0;
      oldest_q      <= '0;
    end else begin
      if (halt_i) begin
        dw_mid_q      <= 1'b0;
        dw_ep_valid_q <= 1'b0;
      end else if (dw_accept) begin
        dw_mid_q <= !io_req_i.last;
        if (io_req_i.last) begin
          dw_ep_valid_q <= 1'b1;
          dw_ep_q       <= io_req_i.epoch;
        end
      end
      if (fenced_i) begin
        oldest_q <= '0;
      end else if (view_i.commit) begin
        oldest_q <= view_i.commit_epoch + 1'b1;
      end
    end
  end

  // the next ordinary store closes in front while this epoch holds a device write
  assign store_close_o = dw_ep_valid_q && (dw_ep_q == epoch_i) && !halt_i;

  // a write that finds the queue full closes the epoch that holds the queued writes
  assign close_front_o = req_dw && !halt_i && !dw_room && hold_has_open;
  // fwd reads of the head, answered in order with the capture's own reads
  logic [3:0] ahead_q;
  logic [3:0] skip_q;
  logic rd_wait_q;
  logic cap_last;

  assign cap_last = rd_rsp_valid_i && cap_rsp_ready_i && rd_rsp_i.last && !amo_rsp_take_o;
  assign amo_rsp_take_o = rd_wait_q && (skip_q == '0) && rd_rsp_valid_i && !halt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q   <= '0;
      skip_q    <= '0;
      rd_wait_q <= 1'b0;
    end else if (discard_i || halt_i) begin
      ahead_q   <= '0;
      skip_q    <= '0;
      rd_wait_q <= 1'b0;
    end else begin
      ahead_q <= ahead_q + 4'(cap_rd_fire_i) - 4'(cap_last);
      if (amo_rd_valid_o && amo_rd_ready_i) begin
        rd_wait_q <= 1'b1;
        skip_q    <= ahead_q - 4'(cap_last);
      end else if (amo_rsp_take_o) begin
        rd_wait_q <= 1'b0;
      end else if (cap_last && (skip_q != '0)) begin
        skip_q <= skip_q - 1'b1;
      end
    end
  end

  // head access: device reads, atomics and exclusives, one at a time
  logic     head_ready;
  err_evt_t log_err;
  addr_t    ird_rsp_addr;

  eb_io_head #(
      .Pair(Pair)
  ) u_head (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_head_i     (req_head),
      .io_req_i       (io_req_i),
      .head_ready_o   (head_ready),
      .head_ready_next_o(head_ready_next_o),
      .head_write_next_o(head_write_next_o),
      .retired_i      (retired_i),
      .epoch_i        (epoch_i),
      .cmp_i          (cmp_i),
      .view_i         (view_i),
      .halt_i         (halt_i),
      .discard_i      (discard_i),
      .fenced_i       (fenced_i),
      .undrained_i    (undrained_i),
      .hold_idle_i    (hold_idle),
      .rsp_room_i     (rsp_room),
      .rsp_push_dw_i  (rsp_push_dw),
      .rsp_push_o     (rsp_push_head),
      .rsp_o          (rsp_head),
      .ird_valid_o    (ird_valid_o),
      .ird_o          (ird_o),
      .ird_ready_i    (ird_ready_i),
      .ird_rsp_valid_i(ird_rsp_valid_i),
      .ird_rsp_i      (ird_rsp_i),
      .ird_rsp_addr_o (ird_rsp_addr),
      .amo_rd_valid_o (amo_rd_valid_o),
      .amo_rd_o       (amo_rd_o),
      .amo_rd_ready_i (amo_rd_ready_i),
      .rd_rsp_i       (rd_rsp_i),
      .amo_rsp_take_i (amo_rsp_take_o),
      .cap_rd_hold_o  (cap_rd_hold_o),
      .amo_wr_valid_o (amo_wr_valid_o),
      .amo_wr_o       (amo_wr_o),
      .amo_wr_ready_i (amo_wr_ready_i),
      .amo_wr_head_o  (amo_wr_head_o),
      .lock_req_o     (lock_req_o),
      .lock_line_o    (lock_line_o),
      .lock_release_o (lock_release_o),
      .lock_held_i    (lock_held_i),
      .res_set_o      (res_set_o),
      .res_line_o     (res_line_o),
      .res_clear_o    (res_clear_o),
      .res_valid_i    (res_valid_i),
      .res_line_i     (res_line_i),
      .close_after_o  (close_after_o),
      .after_count_o  (after_count_o),
      .inj_i          (inj_i),
      .inj_done_o     (inj_done_o),
      .log_err_o      (log_err),
      .fatal_o        (fatal_o)
  );

  // ready does not wait for valid, so that the core's w ready never depends on its w valid
  assign io_req_ready_o = rst_ni && ((io_req_i.kind == IoDevWrite) ? dw_ready : head_ready);

  // responses
  assign rsp_in = rsp_push_dw ? io_rsp_t
'{is_b: 1'b1, id: io_req_i.id, data: '0, resp: RespOkay, last: 1'b1, gen: io_req_i.gen}
      : rsp_head;

  // answers still queued at a halt belong to requests that the capture unit answers itself
  eb_fifo #(
      .Width($bits(io_rsp_t)),
      .Depth(IoRspDepth)
  ) u_rsp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (halt_i),
      .push_valid_i(rsp_push_dw || rsp_push_head),
      .push_data_i (rsp_in),
      .push_ready_o(rsp_room),
      .pop_valid_o (io_rsp_valid_o),
      .pop_data_o  (io_rsp_o),
      .pop_ready_i (io_rsp_ready_i),
      .count_o     (rsp_count)
  );

  // error events: log ecc first, a manager error of a device read waits one cycle behind it
  err_evt_t err_q;
  err_evt_t err_hold_q;
  err_evt_t mgr_evt;

  // a read that the drain's firewall refused is recorded by the drain alone
  always_comb begin
    mgr_evt = '0;
    mgr_evt.valid = ird_rsp_valid_i && (ird_rsp_i.resp != RespOkay) && !ird_rsp_deny_i;
    mgr_evt.kind = ErrMgrResp;
    mgr_evt.pair = Pair;
    mgr_evt.addr = ird_rsp_addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q      <= '0;
      err_hold_q <= '0;
    end else if (log_err.valid) begin
      err_q      <= log_err;
      err_hold_q <= mgr_evt;
    end else if (err_hold_q.valid) begin
      err_q      <= err_hold_q;
      err_hold_q <= mgr_evt;
    end else begin
      err_q      <= mgr_evt;
      err_hold_q <= '0;
    end
  end

  assign err_o = err_q;

  `EB_ASSERT(DwPermissionKept,
             dw_ready_next_o && !dw_accept && !halt_i |=>
             dw_room || (io_req_i.len != $past(io_req_i.len)))
  `EB_ASSERT(RspNeverLost, (rsp_push_dw || rsp_push_head) |-> rsp_room)
  `EB_ASSERT(NoAnswerAcrossHalt, halt_i |=> !io_rsp_valid_o)
  `EB_ASSERT(ErrHoldNotLost, log_err.valid |-> !err_hold_q.valid)
  `EB_ASSERT(TakeOnlyWhenWaiting, amo_rsp_take_o |-> rd_wait_q)
  `EB_ASSERT(AheadNoWrap, !(ahead_q == '1 && cap_rd_fire_i))

endmodule
