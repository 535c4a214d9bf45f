`include "eb_assert.svh"

// closes, rollback, the core contract and the i/o rules of one pair
module eb_cover_pair
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // core ports
    input core_req_t main_req_i,
    input core_rsp_t main_rsp_i,
    input ctrl_in_t  ctrl_main_i,
    input ctrl_in_t  ctrl_chk_i,
    input ctrl_out_t ctrl_main_out_i,
    input ctrl_out_t ctrl_chk_out_i,
    input logic      fence_clear_i,
    input logic      active_i,

    // epoch control
    input logic    [1:0] state_i,
    input logic    [1:0] ahead_main_i,
    input logic          has_ckpt_i,
    input logic          detect_i,
    input logic          rollback_now_i,
    input logic          fence_now_i,
    input logic          commit_now_i,
    input logic          halt_timeout_i,
    input logic    [1:0] retries_i,
    input logic          closable_i,
    input logic          closed_i,
    input count_t        lim_a_i,
    input logic          front_ok_i,
    input logic          after_ok_i,
    input logic          margin_ok_i,
    input logic          early_we_i,
    input logic          refuse_i,
    input refuse_e       refuse_reason_i,
    input logic          restore_err_i,
    input logic          commit_defer_i,
    input logic          io_commit_defer_i,

    // close triggers by cause
    input logic       ar_front_held_i,
    input req_class_e ar_front_cls_i,
    input logic       w_front_held_i,
    input req_class_e w_front_cls_i,
    input logic       io_close_front_i,
    input logic       close_margin_i,
    input logic       wm_close_i,
    input logic       reclaim_close_i,
    input logic       irq_close_i,

    // i/o unit
    input logic      [      4:0] io_state_i,
    input logic      [AtopW-1:0] io_atop_i,
    input logic      [      2:0] io_size_i,
    input logic                  io_replay_i,
    input logic                  io_log_hit_i,
    input logic                  io_log_hit_done_i,
    input logic                  io_issue_ok_i,
    input logic                  io_hold_idle_i,
    input logic                  io_dw_accept_i,
    input line_cnt_t             undrained_i,
    input logic                  dwr_valid_i,
    input logic                  dwr_ready_i,
    input logic                  ird_valid_i,
    input logic                  ird_ready_i
);

  localparam logic [1:0] StRun = 2'd0;
  localparam logic [1:0] StHalt = 2'd1;
  localparam logic [1:0] StRestore = 2'd2;
  localparam logic [1:0] StFenced = 2'd3;

  // i/o head states as eb_io numbers them
  localparam logic [4:0] HLook = 5'd1;
  localparam logic [4:0] HWait = 5'd2;
  localparam logic [4:0] HCalc = 5'd7;
  localparam logic [4:0] HShWait = 5'd9;
  localparam logic [4:0] HShCalc = 5'd16;

  // main core reads outstanding
  logic [7:0] reads_q;
  logic       ar_fire;
  logic       r_last;

  assign ar_fire = main_req_i.ar_valid && main_rsp_i.ar_ready;
  assign r_last  = main_rsp_i.r_valid && main_req_i.r_ready && main_rsp_i.r.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q <= '0;
    end else begin
      reads_q <= reads_q + 8'(ar_fire) - 8'(r_last);
    end
  end

  // past values
  count_t retired_q;
  logic   halt_q;
  logic   halt_read_q;
  logic   halt_req_q;
  logic   restore_seen_q;
  logic   irq_in_halt_q;
  logic   w_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q      <= '0;
      halt_q         <= 1'b0;
      halt_read_q    <= 1'b0;
      halt_req_q     <= 1'b0;
      restore_seen_q <= 1'b0;
      irq_in_halt_q  <= 1'b0;
      w_last_q       <= 1'b0;
    end else begin
      retired_q <= ctrl_main_i.retired;
      halt_q    <= ctrl_main_out_i.halt;
      w_last_q  <= main_req_i.w_valid && main_rsp_i.w_ready && main_req_i.w.last;
      if (ctrl_main_out_i.halt && !halt_q) begin
        halt_read_q    <= reads_q != '0;
        halt_req_q     <= main_req_i.aw_valid || main_req_i.w_valid || main_req_i.ar_valid;
        restore_seen_q <= 1'b0;
        irq_in_halt_q  <= ctrl_main_out_i.irq_valid;
      end else if (ctrl_main_out_i.halt) begin
        restore_seen_q <= restore_seen_q || ctrl_main_out_i.restore_valid;
        irq_in_halt_q  <= irq_in_halt_q || ctrl_main_out_i.irq_valid;
      end
    end
  end

  // causes behind a pending close with the margin, cleared as the pending flag is
  logic margin_dev_q;
  logic margin_wm_q;
  logic margin_reclaim_q;
  logic margin_irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      margin_dev_q     <= 1'b0;
      margin_wm_q      <= 1'b0;
      margin_reclaim_q <= 1'b0;
      margin_irq_q     <= 1'b0;
    end else begin
      margin_dev_q     <= (closable_i ? 1'b0 : margin_dev_q) | close_margin_i;
      margin_wm_q      <= (closable_i ? 1'b0 : margin_wm_q) | wm_close_i;
      margin_reclaim_q <= (closable_i ? 1'b0 : margin_reclaim_q) | reclaim_close_i;
      margin_irq_q     <= (closable_i ? 1'b0 : margin_irq_q) | irq_close_i;
    end
  end

  // deliveries since the pair last started
  logic [1:0] delivered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delivered_q <= '0;
    end else if (ctrl_main_out_i.irq_valid && (delivered_q != 2'd3)) begin
      delivered_q <= delivered_q + 1'b1;
    end
  end

  logic front_read;
  logic front_write;

  assign front_read  = front_ok_i && ar_front_held_i;
  assign front_write = front_ok_i && w_front_held_i && !ar_front_held_i;

  // closes
  `EB_COVER(
      CloseBudget_C,
      (state_i == StRun) && ctrl_main_i.marker && !closed_i && (ctrl_main_i.retired == lim_a_i) && (ahead_main_i == 2'd0) && has_ckpt_i)
  `EB_COVER(CloseRefuseSetRule_C, front_ok_i && refuse_i && (refuse_reason_i == RefuseSetRule))
  `EB_COVER(CloseRefuseSetFull_C, front_ok_i && refuse_i && (refuse_reason_i == RefuseSetFull))
  `EB_COVER(CloseRefuseQuota_C, front_ok_i && refuse_i && (refuse_reason_i == RefuseQuota))
  `EB_COVER(CloseFrontDeviceRead_C, front_read && (ar_front_cls_i == ClsDevice))
  `EB_COVER(CloseFrontSharedRead_C, front_read && (ar_front_cls_i == ClsAtomShared))
  `EB_COVER(CloseFrontSharedAtomic_C, front_write && (w_front_cls_i == ClsAtomShared))
  `EB_COVER(CloseFrontStoreAfterDevice_C, front_write && (w_front_cls_i == ClsCache))
  `EB_COVER(CloseFrontHoldFull_C, front_ok_i && io_close_front_i)
  `EB_COVER(CloseBehindShared_C, after_ok_i)
  `EB_COVER(CloseMarginDeviceWrite_C, margin_ok_i && margin_dev_q)
  `EB_COVER(CloseMarginWatermark_C, margin_ok_i && margin_wm_q)
  `EB_COVER(CloseMarginReclaim_C, margin_ok_i && margin_reclaim_q)
  `EB_COVER(CloseMarginIrq_C, margin_ok_i && margin_irq_q)
  `EB_COVER(CloseWfi_C, early_we_i && ctrl_main_out_i.close_req && !detect_i)

  // rollback in each epoch state_i
  `EB_COVER(RollbackOpenOnly_C, rollback_now_i && (ahead_main_i == 2'd0) && has_ckpt_i)
  `EB_COVER(RollbackClosingAndOpen_C, rollback_now_i && (ahead_main_i != 2'd0))
  `EB_COVER(RollbackWithCommit_C, rollback_now_i && commit_now_i)
  `EB_COVER(RollbackBeforeFirstCommit_C, detect_i && !has_ckpt_i)
  `EB_COVER(RollbackRetry_C, rollback_now_i && (retries_i != 2'd0))
  `EB_COVER(FenceThirdFailure_C, fence_now_i && detect_i && (retries_i == 2'(MaxRetries)))
  `EB_COVER(FenceHaltTimeout_C, halt_timeout_i)
  `EB_COVER(FenceRestoreError_C, (state_i == StRestore) && restore_err_i)
  `EB_COVER(FenceClear_C, (state_i == StFenced) && fence_clear_i)

  // core contract
  `EB_COVER(
      K1ReadOutstandingLaterRequest_C,
      (reads_q != '0) && (main_req_i.aw_valid || main_req_i.ar_valid) && !ctrl_main_out_i.halt)
  `EB_COVER(K2StoreRetiresAtLastBeat_C, w_last_q && (ctrl_main_i.retired != retired_q))
  `EB_COVER(K3RetireTwo_C, ctrl_main_i.retired == retired_q + 2)
  `EB_COVER(
      K3RetiredAtLimit_C,
      (state_i == StRun) && (ctrl_main_i.retired == ctrl_main_out_i.limit) && (ctrl_main_i.retired != '0))
  `EB_COVER(
      K4MarkerWithRequest_C,
      ctrl_main_i.marker && (main_req_i.aw_valid || main_req_i.w_valid || main_req_i.ar_valid))
  `EB_COVER(
      K6HaltWithRequest_C,
      ctrl_main_out_i.halt && !halt_q && (main_req_i.aw_valid || main_req_i.w_valid || main_req_i.ar_valid))
  `EB_COVER(K6AnswerDuringHalt_C, ctrl_main_out_i.halt && main_rsp_i.r_valid)
  `EB_COVER(K7RestartReadOwed_C, ctrl_main_out_i.restart && halt_read_q && restore_seen_q)
  `EB_COVER(K7RestartIrqDropped_C, ctrl_main_out_i.restart && irq_in_halt_q)
  `EB_COVER(K8ReadAnswered_C, main_rsp_i.r_valid && main_req_i.r_ready && !ctrl_main_out_i.halt)
  `EB_COVER(K9RestartAfterRestore_C, ctrl_main_out_i.restart && restore_seen_q)
  `EB_COVER(K9RestartWithoutRestore_C, ctrl_main_out_i.restart && halt_q && !restore_seen_q)
  `EB_COVER(K10IrqAtLimit_C,
            ctrl_main_out_i.irq_valid && (ctrl_main_out_i.irq_count == ctrl_main_out_i.limit))
  `EB_COVER(K10IrqInside_C,
            ctrl_main_out_i.irq_valid && (ctrl_main_out_i.irq_count < ctrl_main_out_i.limit))
  `EB_COVER(
      K11WfiBothCores_C,
      ctrl_main_out_i.close_req && ctrl_main_i.marker && ctrl_chk_i.marker && (ctrl_main_i.retired < ctrl_main_out_i.limit))
  `EB_COVER(K12SecondDelivery_C,
            ctrl_main_out_i.irq_valid && (delivered_q != '0) && !ctrl_main_out_i.restart)

  // device reads and shared atomics
  `EB_COVER(I1WaitDeviceWrites_C,
            ((io_state_i == HLook) || (io_state_i == HShWait)) && !io_log_hit_i && !io_hold_idle_i)
  `EB_COVER(
      I2WaitCommittedLines_C,
      ((io_state_i == HLook) || (io_state_i == HShWait)) && !io_log_hit_i && (undrained_i != '0))
  `EB_COVER(I1Issue_C, ird_valid_i && ird_ready_i)
  `EB_COVER(
      I3ReplayWaitsForData_C,
      ((io_state_i == HLook) || (io_state_i == HWait) || (io_state_i == HShWait)) && io_log_hit_i && !io_log_hit_done_i)
  `EB_COVER(I4ReplayFromLog_C,
            ((io_state_i == HLook) || (io_state_i == HShWait)) && io_log_hit_i && io_log_hit_done_i)

  // device writes
  `EB_COVER(W1DeviceWriteAccepted_C, io_dw_accept_i)
  `EB_COVER(W2ReleasedWriteIssued_C, dwr_valid_i && dwr_ready_i)
  `EB_COVER(W3CommitDeferred_C, io_commit_defer_i && (state_i == StRun))
  `EB_COVER(W4SharedWaitsForB_C, (io_state_i == HShWait) && !io_log_hit_i && !io_hold_idle_i)

  // every atomic operation at 4 and 8 bytes, private and shared
  logic io_calc;

  assign io_calc = (io_state_i == HCalc) || (io_state_i == HShCalc);

  `EB_COVER(AtomicStoreAdd_C, io_calc && (io_atop_i == 6'b010000))
  `EB_COVER(AtomicStoreClr_C, io_calc && (io_atop_i == 6'b010001))
  `EB_COVER(AtomicStoreEor_C, io_calc && (io_atop_i == 6'b010010))
  `EB_COVER(AtomicStoreSet_C, io_calc && (io_atop_i == 6'b010011))
  `EB_COVER(AtomicStoreSmax_C, io_calc && (io_atop_i == 6'b010100))
  `EB_COVER(AtomicStoreSmin_C, io_calc && (io_atop_i == 6'b010101))
  `EB_COVER(AtomicStoreUmax_C, io_calc && (io_atop_i == 6'b010110))
  `EB_COVER(AtomicStoreUmin_C, io_calc && (io_atop_i == 6'b010111))
  `EB_COVER(AtomicLoadAdd_C, io_calc && (io_atop_i == 6'b100000))
  `EB_COVER(AtomicLoadClr_C, io_calc && (io_atop_i == 6'b100001))
  `EB_COVER(AtomicLoadEor_C, io_calc && (io_atop_i == 6'b100010))
  `EB_COVER(AtomicLoadSet_C, io_calc && (io_atop_i == 6'b100011))
  `EB_COVER(AtomicLoadSmax_C, io_calc && (io_atop_i == 6'b100100))
  `EB_COVER(AtomicLoadSmin_C, io_calc && (io_atop_i == 6'b100101))
  `EB_COVER(AtomicLoadUmax_C, io_calc && (io_atop_i == 6'b100110))
  `EB_COVER(AtomicLoadUmin_C, io_calc && (io_atop_i == 6'b100111))
  `EB_COVER(AtomicSwap_C, io_calc && (io_atop_i == 6'b110000))
  `EB_COVER(AtomicCompare_C, io_calc && (io_atop_i == 6'b110001))
  `EB_COVER(AtomicWord_C, io_calc && (io_atop_i != '0) && (io_size_i == 3'd2))
  `EB_COVER(AtomicDouble_C, io_calc && (io_atop_i != '0) && (io_size_i == 3'd3))
  `EB_COVER(AtomicShared_C, (io_state_i == HShCalc) && (io_atop_i != '0))

  // pair reset under traffic
  `EB_COVER(FenceClearWithReads_C, fence_clear_i && (state_i == StFenced) && (reads_q != '0))

endmodule

bind eb_pair eb_cover_pair u_cover_pair (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .main_req_i       (main_req_i),
    .main_rsp_i       (main_rsp_o),
    .ctrl_main_i      (ctrl_main_i),
    .ctrl_chk_i       (ctrl_chk_i),
    .ctrl_main_out_i  (ctrl_main_o),
    .ctrl_chk_out_i   (ctrl_chk_o),
    .fence_clear_i    (fence_clear_i),
    .active_i         (active_o),
    .state_i          (u_epoch.state_q),
    .ahead_main_i     (u_epoch.ahead_q[0]),
    .has_ckpt_i       (u_epoch.has_ckpt_q),
    .detect_i         (u_epoch.detect),
    .rollback_now_i   (u_epoch.rollback_now),
    .fence_now_i      (u_epoch.fence_now),
    .commit_now_i     (u_epoch.commit_now),
    .halt_timeout_i   (u_epoch.halt_timeout),
    .retries_i        (u_epoch.retries_q),
    .closable_i       (u_epoch.closable),
    .closed_i         (u_epoch.closed_a_q),
    .lim_a_i          (u_epoch.lim_a_q),
    .front_ok_i       (u_epoch.front_ok),
    .after_ok_i       (u_epoch.after_ok),
    .margin_ok_i      (u_epoch.margin_ok),
    .early_we_i       (u_epoch.early_we),
    .refuse_i         (refuse_i),
    .refuse_reason_i  (refuse_reason_i),
    .restore_err_i    (restore_err_i),
    .commit_defer_i   (commit_defer_i),
    .io_commit_defer_i(io_commit_defer),
    .ar_front_held_i  (u_capture_main.u_rd.head_valid && u_capture_main.u_rd.front_wait),
    .ar_front_cls_i   (u_capture_main.u_rd.cls),
    .w_front_held_i   (u_capture_main.w_front_held),
    .w_front_cls_i    (u_capture_main.q_cls),
    .io_close_front_i (io_close_front),
    .close_margin_i   (close_margin),
    .wm_close_i       (wm_close_i),
    .reclaim_close_i  (reclaim_close_i),
    .irq_close_i      (irq_close_i),
    .io_state_i       (u_io.u_head.state_q),
    .io_atop_i        (u_io.u_head.atop_q),
    .io_size_i        (u_io.u_head.size_q),
    .io_replay_i      (u_io.u_head.replay_q),
    .io_log_hit_i     (u_io.u_head.log_hit),
    .io_log_hit_done_i(u_io.u_head.log_hit_done),
    .io_issue_ok_i    (u_io.u_head.issue_ok),
    .io_hold_idle_i   (u_io.hold_idle),
    .io_dw_accept_i   (u_io.dw_accept),
    .undrained_i      (undrained_i),
    .dwr_valid_i      (dwr_valid_o),
    .dwr_ready_i      (dwr_ready_i),
    .ird_valid_i      (ird_valid_o),
    .ird_ready_i      (ird_ready_i)
);
