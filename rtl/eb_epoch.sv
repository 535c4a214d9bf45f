`include "eb_assert.svh"

module eb_epoch
  import eb_pkg::*;
#(
    parameter pair_t Pair = '0
) (
    input logic clk_i,
    // the reset also disables the concurrent checks
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // control port
    input  ctrl_in_t ctrl_main_i,
    input  ctrl_in_t ctrl_chk_i,
    output count_t   limit_main_o,
    output count_t   limit_chk_o,
    output logic     close_req_o,
    output logic     halt_o,
    output logic     restart_o,
    output logic     restart_next_o,
    output logic     restore_next_o,

    // per-core epoch state for capture
    output epoch_t epoch_main_o,
    output epoch_t epoch_chk_o,
    output logic   retire_ok_main_o,
    output logic   retire_ok_chk_o,
    output logic   retire_any_main_o,
    output logic   retire_any_chk_o,
    output logic   halt_next_o,
    output logic   retire_ok_main_next_o,
    output logic   retire_ok_chk_next_o,
    output logic   retire_any_main_next_o,
    output logic   retire_any_chk_next_o,
    output logic   issued_chk_next_o,
    input  logic   main_idle_i,
    input  logic   chk_idle_i,

    // configuration
    input pair_cfg_t cfg_i,
    input logic      enable_next_i,
    input logic      fence_clear_i,

    // close triggers
    input logic    refuse_i,
    input refuse_e refuse_reason_i,
    input logic    close_front_i,
    input logic    close_after_i,
    input count_t  after_count_i,
    input logic    close_margin_i,
    input logic    wm_close_i,
    input logic    reclaim_close_i,
    input logic    irq_close_i,

    // commit conditions
    input  cmp_status_t cmp_i,
    input  err_evt_t    mismatch_i,
    input  logic        gather_valid_i,
    input  epoch_t      gather_epoch_i,
    output logic        flush_o,
    input  logic        ckpt_done_i,
    input  logic        ckpt_free_main_i,
    input  logic        ckpt_free_chk_i,
    input  logic        commit_defer_i,
    input  logic        front_hold_i,

    // errors in pair state
    input logic uncorr_i,
    input logic fatal_i,

    // outcome
    output logic   commit_o,
    output epoch_t commit_epoch_o,
    output logic   discard_o,

    // restore
    output logic restore_start_o,
    input  logic restore_done_i,
    input  logic restore_err_i,

    // state
    output logic              active_o,
    output logic              fenced_o,
    output logic              restoring_o,
    output logic        [1:0] retries_o,
    output logic              front_clear_o,
    output logic              front_clear_next_o,
    output epoch_view_t       view_o,
    output err_evt_t          err_o,
    output err_evt_t          mismatch_o
);

  localparam int unsigned NumRoles = 2;
  localparam int unsigned Main = 0;
  localparam int unsigned Chk = 1;
  localparam int unsigned HaltCntW = $clog2(HaltAckLimit + 1);

  typedef enum logic [1:0] {
    StRun     = 2'd0,
    StHalt    = 2'd1,
    StRestore = 2'd2,
    StFenced  = 2'd3
  } pair_state_e;

  // markers sent by a core beyond the committed epoch (0, 1 or 2)
  typedef logic [1:0] ahead_t;

  // core inputs by role
  logic   [NumRoles-1:0] boot_q;
  count_t [NumRoles-1:0] count;
  logic   [NumRoles-1:0] marker;
  logic   [NumRoles-1:0] ack;
  logic   [NumRoles-1:0] free;

  assign count[Main] = ctrl_main_i.retired;
  assign count[Chk] = ctrl_chk_i.retired;
  assign marker[Main] = ctrl_main_i.marker || (boot_q[Main] && ctrl_main_i.ckpt_valid);
  assign marker[Chk] = ctrl_chk_i.marker || (boot_q[Chk] && ctrl_chk_i.ckpt_valid);
  assign ack[Main] = ctrl_main_i.halt_ack;
  assign ack[Chk] = ctrl_chk_i.halt_ack;
  assign free[Main] = ckpt_free_main_i;
  assign free[Chk] = ckpt_free_chk_i;

  // reset-state markers
  // a core released from reset before this block pulses its count-0 marker while the block is
  // still in reset, so the first checkpoint word after reset stands for a marker not seen
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_q <= '1;
    end else begin
      if (ctrl_main_i.marker || ctrl_main_i.ckpt_valid) begin
        boot_q[Main] <= 1'b0;
      end
      if (ctrl_chk_i.marker || ctrl_chk_i.ckpt_valid) begin
        boot_q[Chk] <= 1'b0;
      end
    end
  end

  // registers
  pair_state_e state_q, state_d;
  epoch_t ep_a_q, ep_a_d;
  logic has_ckpt_q, has_ckpt_d;
  count_t lim_a_q, lim_a_d;
  count_t start_a_q, start_a_d;
  count_t lim_b_q, lim_b_d;
  logic lim_b_fixed_q, lim_b_fixed_d;
  logic closed_a_q, closed_a_d;
  logic front_a_q, front_a_d;
  logic margin_pend_q, margin_pend_d;
  ahead_t [NumRoles-1:0] ahead_q, ahead_d;
  logic [NumRoles-1:0] issued_q, issued_d;
  count_t [NumRoles-1:0] limit_q, limit_d;
  logic [NumRoles-1:0] saw_free_q, saw_free_d;
  logic [NumRoles-1:0] acked_q, acked_d;
  logic [1:0] mark_seen_q, mark_seen_d;
  count_t [1:0] mark_cnt_q, mark_cnt_d;
  logic [1:0] cnt_ok_q, cnt_ok_d;
  logic sig_ok_q, sig_ok_d;
  logic halt_q, halt_d;
  logic discard_q, discard_d;
  logic flush_q, flush_d;
  logic commit_q, commit_d;
  epoch_t commit_epoch_q, commit_epoch_d;
  logic restore_start_q, restore_start_d;
  logic restart_q, restart_d;
  logic [HaltCntW-1:0] halt_cnt_q, halt_cnt_d;
  logic rs_done_q, rs_done_d;
  logic [1:0] retries_q, retries_d;
  err_evt_t err_q, err_d;
  logic fence_rec_q, fence_rec_d;
  err_evt_t mismatch_q, mismatch_d;
  logic                  restart_prev_q;
  logic                  over_limit;

  // limit arithmetic
  count_t                next_q;
  logic   [         1:0] next_age_q;
  logic                  lim_a_we;
  logic                  lim_b_avail;
  count_t                lim_b_eff;
  count_t                margin_use_q;
  logic                  margin_below_q;
  logic                  lim_a_we_q;

  // decisions
  logic                  running;
  logic                  both_in_a;
  logic                  close_req_q;
  logic                  sig_now_ok;
  logic                  sig_bad;
  logic                  marker_bad;
  logic                  over_bad;
  logic                  detect;
  logic                  commit_now;
  logic                  halt_timeout;
  logic                  fence_now;
  logic                  rollback_now;
  logic                  closable;
  logic                  front_ok;
  logic                  after_ok;
  logic                  margin_ok;
  logic   [         1:0] retries_eff;
  logic   [NumRoles-1:0] limit_we;
  logic   [NumRoles-1:0] marker_run;

  assign running = state_q == StRun;
  assign marker_run = running ? marker : '0;
  assign both_in_a = (ahead_q[Main] == 2'd0) && (ahead_q[Chk] == 2'd0) && (&issued_q);

  assign lim_b_eff = lim_b_fixed_q ? lim_b_q : next_q;
  assign lim_b_avail = lim_b_fixed_q || (mark_seen_q[0] && (next_age_q == 2'd2));

  // signatures of the oldest open epoch, once both of its markers are in
  assign sig_now_ok = cmp_i.sig_valid && (cmp_i.sig_epoch == ep_a_q) && cmp_i.sig_equal;
  assign sig_bad = running && cmp_i.sig_valid && (cmp_i.sig_epoch == ep_a_q) && !cmp_i.sig_equal
      && (ahead_q[Main] != 2'd0) && (ahead_q[Chk] != 2'd0);

  // commit of the oldest uncommitted epoch
  assign commit_now = running
      && (ahead_q[Main] != 2'd0) && (ahead_q[Chk] != 2'd0)
      && cnt_ok_q[0]
      && (sig_ok_q || sig_now_ok)
      && !(cmp_i.pend_valid && (cmp_i.pend_epoch == ep_a_q))
      && !(gather_valid_i && (gather_epoch_i == ep_a_q))
      && ckpt_done_i
      && !commit_defer_i
      && lim_b_avail;

  // a core above its limit in its oldest open epoch can no longer end that epoch there
  assign over_bad = running && !restart_q && over_limit;

  // detection and fence
  assign detect = running && (mismatch_i.valid || uncorr_i || sig_bad || marker_bad || over_bad);
  assign retries_eff = commit_now ? 2'd0 : retries_q;
  // the acknowledgements come through the port registers, so the count runs a cycle longer
  assign halt_timeout = (state_q == StHalt) && (halt_cnt_q == HaltCntW'(HaltAckLimit))
      && !((acked_q[Main] || ack[Main]) && (acked_q[Chk] || ack[Chk]));
  assign fence_now = (state_q != StFenced)
      && (fatal_i
          || (detect && (retries_eff == 2'(MaxRetries)))
          || halt_timeout
          || ((state_q == StRestore) && restore_err_i));
  assign rollback_now = detect && !fence_now;

  // closes apply only while both cores run the oldest open epoch
  assign closable = running && !detect && has_ckpt_q && both_in_a && !(|marker);
  assign front_ok = closable && (refuse_i || close_front_i) && !front_hold_i
      && (count[Main] > start_a_q) && (count[Chk] <= count[Main]) && (count[Main] < lim_a_q);
  // a shared atomic ends its epoch right behind itself, so the epoch holds only its write
  assign after_ok = closable && close_after_i && !front_hold_i && (count[Main] >= start_a_q)
      && (count[Chk] <= count[Main]) && (count[Main] < after_count_i)
      && (after_count_i < lim_a_q);
  // the margin target is compared with the oldest limit a cycle early, which holds while that
  // limit was not written in between
  assign margin_ok = closable && margin_pend_q && !lim_a_we_q && margin_below_q;

  // markers
  logic   [         1:0] seen_m;
  count_t [         1:0] mark_cnt_m;
  logic   [         1:0] cnt_ok_m;
  logic                  early_we;
  logic                  early_partner;
  logic                  early_role;
  count_t                early_count;

  eb_epoch_marks u_marks (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .marker_i       (marker_run),
      .count_i        (count),
      .ahead_i        (ahead_q),
      .issued_i       (issued_q),
      .seen_i         (mark_seen_q),
      .mark_cnt_i     (mark_cnt_q),
      .cnt_ok_i       (cnt_ok_q),
      .commit_i       (commit_now),
      .lim_a_i        (lim_a_q),
      .lim_b_i        (lim_b_eff),
      .close_req_i    (close_req_q),
      .running_i      (running),
      .restart_i      (restart_q),
      .detect_i       (detect),
      .limit_i        (limit_q),
      .seen_o         (seen_m),
      .mark_cnt_o     (mark_cnt_m),
      .cnt_ok_o       (cnt_ok_m),
      .marker_bad_o   (marker_bad),
      .early_we_o     (early_we),
      .early_partner_o(early_partner),
      .early_role_o   (early_role),
      .early_count_o  (early_count),
      .over_o         (over_limit),
      .restart_prev_o (restart_prev_q)
  );

  always_comb begin
    state_d = state_q;
    ep_a_d = ep_a_q;
    has_ckpt_d = has_ckpt_q;
    lim_a_d = lim_a_q;
    start_a_d = start_a_q;
    lim_b_d = lim_b_q;
    lim_b_fixed_d = lim_b_fixed_q;
    closed_a_d = closed_a_q;
    front_a_d = front_a_q;
    margin_pend_d = margin_pend_q;
    ahead_d = ahead_q;
    issued_d = issued_q;
    limit_d = limit_q;
    saw_free_d = saw_free_q | free;
    acked_d = acked_q;
    mark_seen_d = mark_seen_q;
    mark_cnt_d = mark_cnt_q;
    cnt_ok_d = cnt_ok_q;
    sig_ok_d = sig_ok_q;
    halt_d = halt_q;
    discard_d = 1'b0;
    flush_d = 1'b0;
    commit_d = 1'b0;
    commit_epoch_d = commit_epoch_q;
    restore_start_d = 1'b0;
    restart_d = 1'b0;
    halt_cnt_d = halt_cnt_q;
    rs_done_d = rs_done_q;
    retries_d = retries_q;
    err_d = '0;
    fence_rec_d = 1'b0;
    mismatch_d = '0;
    lim_a_we = 1'b0;
    limit_we = '0;

    if (sig_now_ok && (ahead_q[Main] != 2'd0) && (ahead_q[Chk] != 2'd0)) begin
      sig_ok_d = 1'b1;
    end

    // commit shifts the second epoch into the first slot
    if (commit_now) begin
      commit_d = 1'b1;
      commit_epoch_d = ep_a_q;
      ep_a_d = ep_a_q + 1'b1;
      has_ckpt_d = 1'b1;
      retries_d = '0;
      start_a_d = lim_a_q;
      lim_a_d = lim_b_eff;
      lim_a_we = 1'b1;
      lim_b_fixed_d = 1'b0;
      closed_a_d = 1'b0;
      front_a_d = 1'b0;
      sig_ok_d = 1'b0;
      for (int r = 0; r < NumRoles; r++) begin
        ahead_d[r] = ahead_q[r] - 1'b1;
      end
    end

    // markers
    mark_seen_d = seen_m;
    mark_cnt_d = mark_cnt_m;
    cnt_ok_d = cnt_ok_m;
    if (early_we && !detect) begin
      lim_a_d  = early_count;
      lim_a_we = 1'b1;
      if (early_partner) begin
        limit_d[early_role^1'b1]  = early_count;
        limit_we[early_role^1'b1] = 1'b1;
      end
    end

    for (int r = 0; r < NumRoles; r++) begin
      if (marker_run[r]) begin
        ahead_d[r] = ahead_d[r] + 1'b1;
        issued_d[r] = 1'b0;
        limit_d[r] = count[r];
        limit_we[r] = 1'b1;
        saw_free_d[r] = free[r];
      end
    end
    flush_d = marker_run[Main];

    // next limit for a core waiting at its marker; epoch 1 waits for the first commit, since
    // before it there is no checkpoint to roll back to
    for (int r = 0; r < NumRoles; r++) begin
      if (running && !detect && !commit_now && cfg_i.enable && has_ckpt_q && !issued_q[r]
          && !marker[r]) begin
        if (ahead_q[r] == 2'd0) begin
          issued_d[r] = 1'b1;
          limit_d[r]  = lim_a_q;
          limit_we[r] = 1'b1;
        end else if ((ahead_q[r] == 2'd1) && lim_b_avail && (saw_free_q[r] || free[r])) begin
          issued_d[r] = 1'b1;
          limit_d[r] = lim_b_eff;
          limit_we[r] = 1'b1;
          lim_b_d = lim_b_eff;
          lim_b_fixed_d = 1'b1;
        end
      end
    end

    // closes
    margin_pend_d = ((closable && !lim_a_we_q) ? 1'b0 : margin_pend_q)
        | close_margin_i | wm_close_i | reclaim_close_i | irq_close_i;
    if (front_ok || after_ok || margin_ok) begin
      lim_a_d = front_ok ? count[Main] : after_ok ? after_count_i : margin_use_q;
      lim_a_we = 1'b1;
      limit_d[Main] = lim_a_d;
      limit_d[Chk] = lim_a_d;
      limit_we = '1;
    end
    if (front_ok || after_ok || (closable && margin_pend_q && !lim_a_we_q)) begin
      closed_a_d = 1'b1;
    end
    if (front_ok) begin
      front_a_d = 1'b1;
    end

    // rollback sequence
    case (state_q)
      StHalt: begin
        halt_cnt_d = halt_cnt_q + 1'b1;
        if (halt_cnt_q > HaltCntW'(1)) begin
          acked_d = acked_q | ack;
        end
        // before the first commit the cores still hold their reset state, so nothing is restored
        if (&acked_d) begin
          restore_start_d = has_ckpt_q;
          rs_done_d = !has_ckpt_q;
          state_d = StRestore;
        end
      end
      StRestore: begin
        rs_done_d = rs_done_q || restore_done_i;
        if (rs_done_d && main_idle_i && chk_idle_i) begin
          restart_d = 1'b1;
          halt_d = 1'b0;
          state_d = StRun;
          limit_d = {NumRoles{lim_a_q}};
          limit_we = '1;
        end
      end
      StFenced: begin
        if (fence_clear_i) begin
          state_d = StRun;
          halt_d = 1'b0;
          restart_d = 1'b1;
          ep_a_d = '0;
          has_ckpt_d = 1'b0;
          lim_a_d = '0;
          lim_a_we = 1'b1;
          start_a_d = '0;
          lim_b_fixed_d = 1'b0;
          closed_a_d = 1'b0;
          front_a_d = 1'b0;
          margin_pend_d = 1'b0;
          retries_d = '0;
          ahead_d = '0;
          issued_d = '1;
          limit_d = '0;
          limit_we = '1;
          mark_seen_d = '0;
          cnt_ok_d = '0;
          sig_ok_d = 1'b0;
        end
      end
      default: ;
    endcase

    // detection drops every uncommitted epoch of the pair
    if (rollback_now || (fence_now && running)) begin
      halt_d = 1'b1;
      discard_d = 1'b1;
      ahead_d = '0;
      issued_d = '1;
      mark_seen_d = '0;
      cnt_ok_d = '0;
      sig_ok_d = 1'b0;
      lim_b_fixed_d = 1'b0;
      front_a_d = 1'b0;
      flush_d = 1'b0;
      halt_cnt_d = '0;
      acked_d = '0;
    end
    if (rollback_now) begin
      state_d   = StHalt;
      retries_d = retries_eff + 1'b1;
    end

    // own detections; a signature mismatch is normally reported by the compare unit itself
    if (marker_bad || over_bad || (sig_bad && !mismatch_i.valid)) begin
      mismatch_d.valid = 1'b1;
      mismatch_d.kind  = (marker_bad || over_bad) ? ErrMmMarker : ErrMmSig;
      mismatch_d.pair  = Pair;
      mismatch_d.multi = (marker_bad || over_bad) && sig_bad && !mismatch_i.valid;
    end

    if (fence_now) begin
      state_d = StFenced;
      halt_d = 1'b1;
      restore_start_d = 1'b0;
      restart_d = 1'b0;
      err_d.valid = 1'b1;
      err_d.kind = halt_timeout ? ErrHaltTimeout : ErrFence;
      err_d.pair = Pair;
      err_d.addr = addr_t'(ep_a_d);
      fence_rec_d = halt_timeout;
    end else if (fence_rec_q) begin
      err_d.valid = 1'b1;
      err_d.kind  = ErrFence;
      err_d.pair  = Pair;
      err_d.addr  = addr_t'(ep_a_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StRun;
      ep_a_q <= '0;
      has_ckpt_q <= 1'b0;
      lim_a_q <= '0;
      start_a_q <= '0;
      lim_b_q <= '0;
      lim_b_fixed_q <= 1'b0;
      closed_a_q <= 1'b0;
      front_a_q <= 1'b0;
      margin_pend_q <= 1'b0;
      ahead_q <= '0;
      issued_q <= '1;
      limit_q <= '0;
      saw_free_q <= '0;
      acked_q <= '0;
      mark_seen_q <= '0;
      mark_cnt_q <= '0;
      cnt_ok_q <= '0;
      sig_ok_q <= 1'b0;
      halt_q <= 1'b0;
      discard_q <= 1'b0;
      flush_q <= 1'b0;
      commit_q <= 1'b0;
      commit_epoch_q <= '0;
      restore_start_q <= 1'b0;
      restart_q <= 1'b0;
      halt_cnt_q <= '0;
      rs_done_q <= 1'b0;
      retries_q <= '0;
      err_q <= '0;
      fence_rec_q <= 1'b0;
      mismatch_q <= '0;
    end else begin
      state_q <= state_d;
      ep_a_q <= ep_a_d;
      has_ckpt_q <= has_ckpt_d;
      lim_a_q <= lim_a_d;
      start_a_q <= start_a_d;
      lim_b_q <= lim_b_d;
      lim_b_fixed_q <= lim_b_fixed_d;
      closed_a_q <= closed_a_d;
      front_a_q <= front_a_d;
      margin_pend_q <= margin_pend_d;
      ahead_q <= ahead_d;
      issued_q <= issued_d;
      limit_q <= limit_d;
      saw_free_q <= saw_free_d;
      acked_q <= acked_d;
      mark_seen_q <= mark_seen_d;
      mark_cnt_q <= mark_cnt_d;
      cnt_ok_q <= cnt_ok_d;
      sig_ok_q <= sig_ok_d;
      halt_q <= halt_d;
      discard_q <= discard_d;
      flush_q <= flush_d;
      commit_q <= commit_d;
      commit_epoch_q <= commit_epoch_d;
      restore_start_q <= restore_start_d;
      restart_q <= restart_d;
      halt_cnt_q <= halt_cnt_d;
      rs_done_q <= rs_done_d;
      retries_q <= retries_d;
      err_q <= err_d;
      fence_rec_q <= fence_rec_d;
      mismatch_q <= mismatch_d;
    end
  end

  eb_epoch_next u_next (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .budget_i      (cfg_i.budget),
      .lim_a_i       (lim_a_q),
      .lim_a_we_i    (lim_a_we),
      .count_main_i  (count[Main]),
      .count_chk_i   (count[Chk]),
      .next_o        (next_q),
      .next_age_o    (next_age_q),
      .margin_o      (margin_use_q),
      .margin_below_o(margin_below_q),
      .lim_a_we_q_o  (lim_a_we_q)
  );

  // close request at the port, from the next state so that it keeps its cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_req_q <= 1'b0;
    end else begin
      close_req_q <= (state_d == StRun) && closed_a_d && (ahead_d[Main] == 2'd0) &&
          (ahead_d[Chk] == 2'd0) && (&issued_d);
    end
  end

  `EB_ASSERT(CloseReqRetimed, close_req_q == (running && closed_a_q && both_in_a))

  // retire permissions
  logic [NumRoles-1:0] held_next;
  logic [NumRoles-1:0] any_next;
  logic [NumRoles-1:0] held;
  logic [NumRoles-1:0] any;
  logic                front;
  logic                front_next;

  eb_epoch_retire u_retire (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .count_i       (count),
      .limit_i       (limit_q),
      .limit_we_i    (limit_we),
      .lim_a_we_i    (lim_a_we),
      .commit_i      (commit_now),
      .restart_i     (restart_q),
      .restart_prev_i(restart_prev_q),
      .ahead_main_i  (ahead_q[Main]),
      .start_a_i     (start_a_q),
      .lim_a_i       (lim_a_q),
      .held_next_o   (held_next),
      .any_next_o    (any_next),
      .held_o        (held),
      .any_o         (any),
      .front_next_o  (front_next),
      .front_o       (front)
  );

  // outputs
  assign limit_main_o = limit_q[Main];
  assign limit_chk_o = limit_q[Chk];
  assign close_req_o = close_req_q;
  assign halt_o = halt_q;
  assign restart_o = restart_q;
  assign epoch_main_o = ep_a_q + epoch_t'(ahead_q[Main]);
  assign epoch_chk_o = ep_a_q + epoch_t'(ahead_q[Chk]);
  assign active_o = cfg_i.enable && (state_q != StFenced);
  assign retire_ok_main_o = active_o && running && !halt_q && held[Main];
  assign retire_ok_chk_o = active_o && running && !halt_q && held[Chk];
  assign retire_any_main_o = active_o && running && !halt_q && any[Main];
  assign retire_any_chk_o = active_o && running && !halt_q && any[Chk];

  // the same permissions for the next cycle, for the registered readies of the core ports
  logic run_next;

  assign run_next = enable_next_i && (state_d == StRun) && !halt_d;
  assign halt_next_o = halt_d;
  assign restart_next_o = restart_d;
  assign restore_next_o = restore_start_d;
  assign retire_ok_main_next_o = run_next && held_next[Main];
  assign retire_ok_chk_next_o = run_next && held_next[Chk];
  assign retire_any_main_next_o = run_next && any_next[Main];
  assign retire_any_chk_next_o = run_next && any_next[Chk];

  // The checker's limit of its epoch stands in the next cycle, unless the pair halts. A marker
  // in this cycle ends that limit, so it is refused here.
  assign issued_chk_next_o = enable_next_i && running && issued_q[Chk] && !marker[Chk];
  assign flush_o = flush_q;
  assign commit_o = commit_q;
  assign commit_epoch_o = commit_epoch_q;
  assign discard_o = discard_q;
  assign restore_start_o = restore_start_q;
  assign fenced_o = state_q == StFenced;
  assign restoring_o = state_q == StRestore;
  assign retries_o = retries_q;
  assign err_o = err_q;
  assign mismatch_o = mismatch_q;

  // the main core stands at the first instruction of its epoch
  assign front_clear_o = retire_ok_main_o && front;
  assign front_clear_next_o = retire_ok_main_next_o && front_next;

  assign view_o = '{
          running: running && active_o,
          commit: commit_q,
          commit_epoch: commit_epoch_q,
          commit_count: start_a_q,
          boundary: lim_a_q,
          closed: closed_a_q,
          front: front_a_q,
          restart: restart_q
      };

  // inputs not used by this unit
  logic unused;
  assign unused = ^{refuse_reason_i, ctrl_main_i.ckpt_data, ctrl_chk_i.ckpt_data, mismatch_i.kind,
                    mismatch_i.pair, mismatch_i.addr, mismatch_i.syndrome,
                    mismatch_i.corrected, mismatch_i.multi, mismatch_i.corr_extra, cfg_i};

`ifndef EB_NO_SVA
  localparam int unsigned AgeW = $clog2(RestartLimit + 2) + 1;

  // cycles since detection, counting the halt cycle as 1
  logic [AgeW-1:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (rollback_now) begin
      age_q <= AgeW'(1);
    end else if (restart_q || (state_q == StFenced) || running) begin
      age_q <= '0;
    end else if (age_q != '1) begin
      age_q <= age_q + 1'b1;
    end
  end

  `EB_ASSERT(RestartInTime,
             (state_q == StHalt || state_q == StRestore) |-> age_q <= AgeW'(RestartLimit))
  `EB_ASSERT(AtMostTwoMain, (ahead_q[Main] <= 2'd2) && ((ahead_q[Main] != 2'd2) || !issued_q[Main]))
  `EB_ASSERT(AtMostTwoChk, (ahead_q[Chk] <= 2'd2) && ((ahead_q[Chk] != 2'd2) || !issued_q[Chk]))
  // a core may pass its limit after an upset, but the block never lowers a limit below a count
  `EB_ASSERT(CloseNotBelowCount,
             (front_ok || after_ok) |-> (lim_a_d >= count[Main]) && (lim_a_d >= count[Chk]))
  `EB_ASSERT(EarlyNotBelowCount,
             (early_we && early_partner && !detect) |-> early_count >= count[!early_role])
  `EB_ASSERT(EarlyNotRaised, early_we |-> early_count < (commit_now ? lim_b_eff : lim_a_q))
  `EB_ASSERT(MismatchReported, (marker_bad || over_bad) |=> mismatch_o.valid)
  `EB_ASSERT(NoCommitHalted, commit_o |-> !$past(halt_q))
  // a detection in the cycle a commit is decided replays from the new checkpoint
  `EB_ASSERT(
      CommitThenRollback,
      (commit_o && discard_o) |-> halt_q && (ahead_q == '0) && (ep_a_q == commit_epoch_o + 1'b1))
  `EB_ASSERT(RestartDeadline, restart_o |-> age_q <= AgeW'(RestartLimit))
  `EB_ASSERT(CommitOrder, commit_o |-> ep_a_q == commit_epoch_o + 1'b1)
  `EB_ASSERT(RestartPulse, restart_o |=> !restart_o)
  `EB_ASSERT(DiscardWithHalt, discard_o |-> halt_o)
  `EB_ASSERT(NoRetireHalted, halt_o |-> !(retire_ok_main_o || retire_ok_chk_o))
  `EB_ASSERT(FrontClearAhead, front_clear_next_o |=> front_clear_o)
  `EB_ASSERT(IssuedChkAhead,
             issued_chk_next_o && !halt_d |=> issued_q[Chk] && (ahead_q[Chk] != 2'd2) && running &&
                                               (epoch_chk_o == $past(epoch_chk_o)))
  `EB_ASSERT(AnyWithinHeld,
             (!retire_any_main_o || retire_ok_main_o) && (!retire_any_chk_o || retire_ok_chk_o))
  `EB_ASSERT(LimitsKnown, !$isunknown({limit_q, halt_q, commit_q, discard_q}))
`endif

endmodule
