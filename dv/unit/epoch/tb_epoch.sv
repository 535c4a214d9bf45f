module tb_epoch;
  import eb_pkg::*;

  localparam int Watchdog = 400000;
  localparam int RestoreCycles = CkptWords + 2;
  localparam int Main = 0;
  localparam int Chk = 1;
  localparam int CommitSlack = 3;

  typedef enum int {
    CoreRun,
    CoreWait,
    CoreHalt
  } core_state_e;

  typedef enum int {
    RbIdle,
    RbHalt,
    RbRestore,
    RbFenced
  } rb_state_e;

  logic              clk;
  logic              rst_n;
  ctrl_in_t          ctrl_main;
  ctrl_in_t          ctrl_chk;
  count_t            limit_main;
  count_t            limit_chk;
  logic              close_req;
  logic              halt;
  logic              restart;
  epoch_t            epoch_main;
  epoch_t            epoch_chk;
  logic              retire_ok_main;
  logic              retire_ok_chk;
  logic              retire_any_main;
  logic              retire_any_chk;
  logic              issued_chk_next;
  logic              main_idle;
  logic              chk_idle;
  pair_cfg_t         cfg;
  logic              fence_clear;
  logic              refuse;
  logic              close_front;
  logic              close_margin;
  logic              wm_close;
  logic              reclaim_close;
  logic              irq_close;
  cmp_status_t       cmp;
  err_evt_t          mismatch;
  logic              gather_valid;
  epoch_t            gather_epoch;
  logic              flush;
  logic              ckpt_done;
  logic              ckpt_free_main;
  logic              ckpt_free_chk;
  logic              commit_defer;
  logic              uncorr;
  logic              fatal;
  logic              commit;
  epoch_t            commit_epoch;
  logic              discard;
  logic              restore_start;
  logic              restore_done;
  logic              restore_err;
  logic              active;
  logic              fenced;
  logic              restoring;
  logic        [1:0] retries;
  logic              front_clear;
  err_evt_t          err;
  err_evt_t          own_mismatch;

  // the port registers of the block sit in front of the epoch unit
  ctrl_in_t ctrl_main_reg;
  ctrl_in_t ctrl_chk_reg;
  // verilator lint_off UNUSEDSIGNAL
  logic     held_main;
  logic     held_chk;
  // verilator lint_on UNUSEDSIGNAL

  eb_ctrl_in u_ctrl_main (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .ctrl_i      (ctrl_main),
      .ckpt_ready_i(1'b0),
      .discard_i   (discard),
      .ctrl_o      (ctrl_main_reg),
      .ckpt_held_o (held_main)
  );

  eb_ctrl_in u_ctrl_chk (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .ctrl_i      (ctrl_chk),
      .ckpt_ready_i(1'b0),
      .discard_i   (discard),
      .ctrl_o      (ctrl_chk_reg),
      .ckpt_held_o (held_chk)
  );

  eb_epoch #(
      .Pair('0)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ctrl_main_i      (ctrl_main_reg),
      .ctrl_chk_i       (ctrl_chk_reg),
      .limit_main_o     (limit_main),
      .limit_chk_o      (limit_chk),
      .close_req_o      (close_req),
      .halt_o           (halt),
      .restart_o        (restart),
      .epoch_main_o     (epoch_main),
      .epoch_chk_o      (epoch_chk),
      .retire_ok_main_o (retire_ok_main),
      .retire_ok_chk_o  (retire_ok_chk),
      .retire_any_main_o(retire_any_main),
      .retire_any_chk_o (retire_any_chk),
      .issued_chk_next_o(issued_chk_next),
      .main_idle_i      (main_idle),
      .chk_idle_i       (chk_idle),
      .cfg_i            (cfg),
      .enable_next_i    (cfg.enable),
      .fence_clear_i    (fence_clear),
      .refuse_i         (refuse),
      .refuse_reason_i  (refuse ? RefuseSetFull : RefuseNone),
      .close_front_i    (close_front),
      .close_after_i    (1'b0),
      .after_count_i    ('0),
      .close_margin_i   (close_margin),
      .wm_close_i       (wm_close),
      .reclaim_close_i  (reclaim_close),
      .irq_close_i      (irq_close),
      .cmp_i            (cmp),
      .mismatch_i       (mismatch),
      .gather_valid_i   (gather_valid),
      .gather_epoch_i   (gather_epoch),
      .flush_o          (flush),
      .ckpt_done_i      (ckpt_done),
      .ckpt_free_main_i (ckpt_free_main),
      .ckpt_free_chk_i  (ckpt_free_chk),
      .commit_defer_i   (commit_defer),
      .front_hold_i     (1'b0),
      .uncorr_i         (uncorr),
      .fatal_i          (fatal),
      .commit_o         (commit),
      .commit_epoch_o   (commit_epoch),
      .discard_o        (discard),
      .restore_start_o  (restore_start),
      .restore_done_i   (restore_done),
      .restore_err_i    (restore_err),
      .active_o         (active),
      .fenced_o         (fenced),
      .restoring_o      (restoring),
      .retries_o        (retries),
      .front_clear_o    (front_clear),
      .view_o           (),
      .err_o            (err),
      .mismatch_o       (own_mismatch)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned        seed;
  int                 errors;
  logic        [63:0] rng;

  // one random stream for every thread, so a seed selects the whole run
  function automatic int unsigned rnd();
    rng = rng * 64'd6364136223846793005 + 64'd1442695040888963407;
    return rng[63:32];
  endfunction

  longint      cycle;

  // scenario knobs, written at the falling edge
  longint      block_at;
  longint      wfi_at;
  bit          no_ack               [2];
  int          speed                [2];
  bit          sig_bad_next;
  bit          env_slow;
  bit          restore_fail;
  int          ack_max;

  // core models
  core_state_e cst                  [2];
  longint      cnt                  [2];
  bit          mk                   [2];
  bit          ack                  [2];
  int          ack_wait             [2];
  int          ep                   [2];
  bit          free_seen            [2];
  bit          wfi_hit              [2];

  // checkpoint store model
  int          ck_queue             [2]   [$];
  int          ck_fill              [2];
  bit          ck_full              [2];
  int          ck_epoch             [2];
  bit          ck_free_q            [2];
  bit          ck_block;
  int          free_hold            [2];
  int          done_hold;

  // other units around the pair
  int          sig_delay;
  bit          sig_armed;
  int          pend_until           [int];
  int          gather_left;
  int          idle_left            [2];
  longint      rs_done_at;
  longint      rs_err_at;

  // epoch model
  int          committed;
  longint      end_cnt              [2]   [int];
  longint      lim_of               [int];
  longint      start_of             [int];
  bit          flush_seen           [int];
  bit          sig_seen             [int];
  int          cond_run;
  bit          cond_prev;
  int          rollbacks;
  longint      budget_used          [int];
  bit          triggered            [int];
  bit          budget_changed       [int];
  longint      margin_bound         [int];
  longint      front_at             [int];
  longint      last_budget;

  // rollback expectations
  rb_state_e   rb;
  longint      det_at;
  longint      acks_at;
  longint      start_at;
  longint      done_at;
  longint      restart_due;
  bit          prev_mk_ok;
  bit          prev_quiet;
  longint      fence_due;
  bit          expect_fence;
  bit          timeout_case;
  longint      max_restart;
  int          n_rollbacks;
  int          n_fences;
  int          n_commits;
  int          n_same_cycle;
  int          n_wfi;
  int          n_front;
  int          n_margin;
  int          n_exact;
  int          n_sig_bad;
  int          n_marker_bad;
  bit          fault_marker;
  bit          fault_lead;
  bit          fault_over;
  bit          over_pending;
  bit          fault_extra;
  bit          extra_pending;
  bit          over_seen;
  longint      own_due;
  err_kind_e   own_kind;
  int          n_own;
  bit          marker_fault_seen;
  bit          fault_marker_pending;
  bit          same_cycle_armed;
  longint      restore_count;
  longint      prev_limit           [2];
  longint      prev_cnt             [2];
  longint      prev2_cnt            [2];
  bit          prev_restart;
  bit          prev2_restart;
  // markers as the unit sees them, a cycle after the core sent them
  bit          mk_prev              [2];
  bit          over_seen2;
  bit          mk_ok_prev;
  int          n_no_restore;
  int          n_late_ok;

  assign ctrl_main.retired = count_t'(cnt[Main]);
  assign ctrl_main.marker = mk[Main];
  assign ctrl_main.ckpt_valid = 1'b0;
  assign ctrl_main.ckpt_data = '0;
  assign ctrl_main.halt_ack = ack[Main];
  assign ctrl_chk.retired = count_t'(cnt[Chk]);
  assign ctrl_chk.marker = mk[Chk];
  assign ctrl_chk.ckpt_valid = 1'b0;
  assign ctrl_chk.ckpt_data = '0;
  assign ctrl_chk.halt_ack = ack[Chk];
  assign ckpt_done = ck_full[Main] && ck_full[Chk] && done_hold == 0;
  assign ckpt_free_main = ck_free_q[Main];
  assign ckpt_free_chk = ck_free_q[Chk];

  function automatic longint limit_of(int r);
    return (r == Main) ? longint'(limit_main) : longint'(limit_chk);
  endfunction

  function automatic epoch_t e16(int e);
    return epoch_t'(e);
  endfunction

  function automatic bit has_end(int r, int e);
    return end_cnt[r].exists(e);
  endfunction

  function automatic bit main_ended(int e);
    return end_cnt[Main].exists(e);
  endfunction

  function automatic bit chk_ended(int e);
    return end_cnt[Chk].exists(e);
  endfunction

  function automatic longint max2(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // commit conditions of the oldest open epoch as seen at this edge
  function automatic bit commit_cond();
    int k;
    k = committed + 1;
    if (!has_end(Main, k) || !has_end(Chk, k)) return 0;
    if (!flush_seen.exists(k) || !flush_seen[k]) return 0;
    if (!(sig_seen.exists(k) || (cmp.sig_valid && cmp.sig_epoch == e16(k) && cmp.sig_equal)))
      return 0;
    if (cmp.pend_valid && cmp.pend_epoch == e16(k)) return 0;
    if (gather_valid && gather_epoch == e16(k)) return 0;
    if (!ckpt_done || commit_defer || halt) return 0;
    return 1;
  endfunction

  task automatic fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
  endtask

  task automatic reset_models();
    for (int r = 0; r < 2; r++) begin
      cst[r] = CoreRun;
      cnt[r] = 0;
      mk[r] = 0;
      ack[r] = 0;
      ack_wait[r] = 0;
      ep[r] = 0;
      free_seen[r] = 0;
      wfi_hit[r] = 0;
      ck_queue[r].delete();
      ck_fill[r]   = 0;
      ck_full[r]   = 0;
      ck_free_q[r] = 1;
      free_hold[r] = 0;
      idle_left[r] = 0;
      end_cnt[r].delete();
    end
    sig_armed = 0;
    sig_delay = 0;
    done_hold = 0;
    pend_until.delete();
    gather_left = 0;
    rs_done_at  = -1;
    rs_err_at   = -1;
    committed   = -1;
    lim_of.delete();
    start_of.delete();
    flush_seen.delete();
    sig_seen.delete();
    budget_used.delete();
    triggered.delete();
    budget_changed.delete();
    margin_bound.delete();
    front_at.delete();
    cond_run = 0;
    cond_prev = 0;
    rollbacks = 0;
    rb = RbIdle;
    prev_mk_ok = 0;
    prev_quiet = 0;
    ck_block = 0;
    expect_fence = 0;
    timeout_case = 0;
    lim_of[0] = 0;
    start_of[0] = 0;
    cmp = '0;
    gather_valid = 1'b0;
    gather_epoch = '0;
    main_idle = 1'b1;
    chk_idle = 1'b1;
    restore_done = 1'b0;
    restore_err = 1'b0;
  endtask

  // checks of one edge, on the values of the cycle that ends here
  task automatic check_edge();
    bit cond;
    int k;

    // retire gates from the count of the cycle before last, which reaches the unit through the
    // port registers: retire_ok for a count that has not moved since, retire_any for one that
    // rose by up to 4; both may stay low in the cycle after a new limit and in the three cycles
    // that start at a restart
    for (int r = 0; r < 2; r++) begin
      bit exp_ok;
      bit exp_any;
      bit got;
      bit got_any;
      bit late_ok;
      exp_ok = (cnt[r] < limit_of(r)) && active && !halt;
      exp_any = (prev2_cnt[r] + 4 < limit_of(r)) && active && !halt;
      got = (r == Main) ? retire_ok_main : retire_ok_chk;
      got_any = (r == Main) ? retire_any_main : retire_any_chk;
      late_ok = (limit_of(r) != prev_limit[r]) || restart || prev_restart || prev2_restart;
      if (got_any === 1'b1 && !exp_ok)
        fail($sformatf("retire_any of core %0d at count %0d with limit %0d", r, cnt[r], limit_of(r)
             ));
      if (got_any !== 1'b1 && exp_any && !late_ok)
        fail($sformatf("retire_any of core %0d is %0b, expected 1", r, got_any));
      if (got_any === 1'b1 && got !== 1'b1)
        fail($sformatf("retire_any of core %0d without retire_ok", r));
      if (cnt[r] == prev_cnt[r] && cnt[r] == prev2_cnt[r]) begin
        if (got === 1'b1 && !exp_ok)
          fail($sformatf("retire_ok of core %0d at count %0d with limit %0d", r, cnt[r], limit_of(r)
               ));
        if (got !== 1'b1 && exp_ok) begin
          if (late_ok) n_late_ok++;
          else fail($sformatf("retire_ok of core %0d is %0b, expected 1", r, got));
        end
      end
      if (r == Main) begin
        bit at_front;
        at_front = (ep[Main] - int'(mk[Main]) == committed + 1
                    && cnt[Main] == ((committed < 0) ? 0 : end_cnt[Main][committed]))
            || (ep[Main] - int'(mk[Main]) == committed + 2 && has_end(Main, committed + 1) &&
            cnt[Main] == end_cnt[Main][committed+1]);
        if (cnt[Main] == prev_cnt[Main] && cnt[Main] == prev2_cnt[Main]) begin
          if (front_clear === 1'b1 && !(exp_ok && at_front))
            fail($sformatf("front clear at count %0d, epoch %0d", cnt[Main], ep[Main]));
          // the limit of the cycle after a marker can still be that of the ended epoch
          if (front_clear !== 1'b1 && exp_ok && at_front && !late_ok && !mk_prev[Main])
            fail($sformatf("front clear missing at count %0d, epoch %0d", cnt[Main], ep[Main]));
        end
      end
      prev_limit[r] = limit_of(r);
      prev2_cnt[r]  = prev_cnt[r];
      prev_cnt[r]   = cnt[r];
      if (committed < 0 && !halt && limit_of(r) != 0)
        fail($sformatf("limit %0d of core %0d before the first commit", limit_of(r), r));
      if (!halt && cst[r] != CoreHalt && limit_of(r) < cnt[r] && !over_pending)
        fail($sformatf("limit %0d of core %0d below its count %0d", limit_of(r), r, cnt[r]));
      if (!halt && !restart && !extra_pending && ((r == Main) ? epoch_main : epoch_chk) !== e16(
              ep[r] - int'(mk[r]) - int'(mk_prev[r])
          ))
        fail($sformatf(
             "epoch of core %0d is %0d, expected %0d",
             r,
             (r == Main) ? epoch_main : epoch_chk,
             e16(
                 ep[r] - int'(mk[r]) - int'(mk_prev[r])
             )
             ));
      if (ep[r] - committed > 3 || (cst[r] == CoreRun && !halt && ep[r] - committed > 2))
        fail($sformatf("core %0d in epoch %0d with %0d committed", r, ep[r], committed));
    end
    prev2_restart = prev_restart;
    prev_restart = restart;

    // The checker's limit is reported as standing from the cycle after the unit sees its marker
    // until the unit gives a new limit, and it stands while the checker runs below its limit.
    if (!over_pending && !extra_pending && !fault_marker_pending) begin
      bit waits;
      waits = mk_prev[Chk] || (cst[Chk] == CoreWait && !mk[Chk] && limit_chk <= cnt[Chk]);
      if (issued_chk_next === 1'b1 && (halt || !active || restoring || fenced || waits))
        fail($sformatf("checker limit reported as issued at count %0d, limit %0d, epoch %0d",
                       cnt[Chk], limit_chk, ep[Chk]));
      if (issued_chk_next !== 1'b1 && !halt && active && !restoring && !fenced &&
          cst[Chk] == CoreRun && !mk[Chk] && !mk_prev[Chk] && limit_chk > cnt[Chk])
        fail($sformatf("checker limit %0d above count %0d not reported as issued", limit_chk,
                       cnt[Chk]));
    end
    if (limit_main !== limit_chk && ep[Main] == ep[Chk] && cst[Main] == CoreRun && cst[Chk] == CoreRun
        && !halt && !mk[Main] && !mk[Chk] && !mk_prev[Main] && !mk_prev[Chk] && !wfi_hit[Main]
        && !wfi_hit[Chk])
      fail($sformatf("cores in one epoch with limits %0d and %0d", limit_main, limit_chk));

    // flush one cycle after the unit sees the main marker
    if (prev_quiet && flush !== prev_mk_ok)
      fail($sformatf("flush %0b after main marker %0b", flush, prev_mk_ok));
    prev_mk_ok = mk_ok_prev && !halt;
    mk_ok_prev = mk[Main];
    prev_quiet = !mismatch.valid && !uncorr && !fatal && !sig_bad_next && !fenced
        && !fault_marker_pending;
    if (flush) begin
      if (!flush_seen.exists(ep[Main] - 1) || flush_seen[ep[Main]-1])
        fail("flush without a main marker");
      flush_seen[ep[Main]-1] = 1;
    end

    // close request only while the oldest open epoch has been closed
    if (close_req && (halt || ep[Main] - int'(mk[Main]) - int'(mk_prev[Main]) != committed + 1
                      || ep[Chk] - int'(mk[Chk]) - int'(mk_prev[Chk]) != committed + 1))
      fail("close request outside the oldest open epoch");

    // commit
    k = committed + 1;
    if (commit) begin
      if (!cond_prev) fail($sformatf("commit of %0d without its conditions", commit_epoch));
      if (commit_epoch !== e16(k)) fail($sformatf("commit of %0d, expected %0d", commit_epoch, k));
      committed = k;
      // with a detection in the decision cycle the count restarted there
      if (!discard) rollbacks = 0;
      n_commits++;
      ck_full[Main] = 0;
      ck_full[Chk] = 0;
      ck_fill[Main] = 0;
      ck_fill[Chk] = 0;
      ck_block = 1;
      sig_armed = 0;
      // the epoch after the commit starts at its end count
      start_of[k+1] = end_cnt[Main][k];
    end
    cond = commit_cond();
    if (cond && !commit) begin
      cond_run++;
      if (cond_run > CommitSlack) fail($sformatf("epoch %0d not committed though ready", k));
    end else begin
      cond_run = 0;
    end
    cond_prev = cond && !commit;
  endtask

  // rollback, fence and restart timing
  task automatic check_rollback();
    bit detect;
    bit sig_fault;
    bit over_fault;
    bit extra_fault;
    for (int r = 0; r < 2; r++) begin
      bit both_ended;
      both_ended = has_end(r, ep[r] - 1) && has_end(1 - r, ep[r] - 1);
      if (mk_prev[r] && both_ended) begin
        if (end_cnt[r][ep[r]-1] != end_cnt[1-r][ep[r]-1]) marker_fault_seen = 1;
      end
    end
    sig_fault = cmp.sig_valid && !cmp.sig_equal && cmp.sig_epoch == e16(committed + 1) &&
        has_end(Main, committed + 1) && has_end(Chk, committed + 1);
    // a core above its limit is seen one cycle after its count
    over_fault = over_seen2;
    over_seen2 = over_seen;
    over_seen = over_pending && (cnt[Main] > limit_of(Main) || cnt[Chk] > limit_of(Chk));
    extra_fault = extra_pending && mk_prev[Chk];
    detect = !halt && rst_n && rb == RbIdle
        && (mismatch.valid || uncorr || marker_fault_seen || sig_fault || over_fault || extra_fault);

    // marker, limit and signature faults that the compare unit does not report come with a
    // mismatch report of epoch control one cycle after detection
    if (cycle == own_due) begin
      if (!own_mismatch.valid || own_mismatch.kind != own_kind)
        fail($sformatf("own mismatch report %p, expected kind %s", own_mismatch, own_kind.name()));
      else n_own++;
    end else if (own_mismatch.valid) begin
      fail($sformatf("own mismatch report %p with no detection", own_mismatch));
    end

    case (rb)
      RbHalt: begin
        if (cycle == det_at + 1) begin
          if (!halt || !discard) fail("halt and discard not in the cycle after detection");
        end else if (discard) begin
          fail("discard longer than one cycle");
        end
        if (!halt) fail("halt dropped while halting");
        if (expect_fence) begin
          if (cycle == fence_due) begin
            if (!fenced) fail("pair not fenced in time");
            if (!err.valid || err.kind != (timeout_case ? ErrHaltTimeout : ErrFence))
              fail($sformatf("fence record %p", err));
            rb = RbFenced;
            n_fences++;
          end else if (fenced) begin
            fail("fenced early");
          end
        end
        if (restore_start && committed < 0) begin
          fail("restore_start with no committed checkpoint");
        end else if (restore_start) begin
          if (expect_fence || acks_at < 0 || cycle != acks_at + 2)
            fail($sformatf("restore_start at %0d, acks at %0d", cycle, acks_at));
          rb = RbRestore;
          start_at = cycle;
          rs_done_at = restore_fail ? cycle + 40 : cycle + RestoreCycles;
          rs_err_at = restore_fail ? cycle + 40 : -1;
          done_at = -1;
          restart_due = -1;
        end else if (acks_at >= 0 && cycle == acks_at + 2 && !expect_fence && committed < 0) begin
          // the cores keep their reset state and restart with no restore words
          rb = RbRestore;
          start_at = cycle;
          done_at = cycle;
          restart_due = (main_idle && chk_idle) ? cycle + 1 : -1;
          n_no_restore++;
        end else if (acks_at >= 0 && cycle == acks_at + 2 && !expect_fence) begin
          fail("no restore_start after both acks");
        end
        if (acks_at < 0 && cycle >= det_at + 2 && ack[Main] && ack[Chk]) acks_at = cycle;
      end
      RbRestore: begin
        if (!halt && !restart) fail("halt dropped before restart");
        if (restart) begin
          longint took;
          took = cycle - det_at;
          if (cycle != restart_due)
            fail($sformatf("restart at %0d, expected %0d", cycle, restart_due));
          if (took > RestartLimit) fail($sformatf("restart %0d cycles after detection", took));
          if (took > max_restart) max_restart = took;
          rb = RbIdle;
        end else if (cycle == restart_due) begin
          fail("restart late");
        end
        if (restore_fail && cycle == rs_err_at + 1) begin
          if (!fenced || !err.valid || err.kind != ErrFence) fail("restore error did not fence");
          rb = RbFenced;
          n_fences++;
        end
        if (restore_done) done_at = cycle;
        if (rb == RbRestore && restart_due < 0 && done_at >= 0 && main_idle && chk_idle)
          restart_due = cycle + 1;
      end
      RbFenced: begin
        if (!halt || !fenced) fail("fence left without clear");
        if (commit || restore_start || restart) fail("activity while fenced");
      end
      default: ;
    endcase

    if (detect) begin
      if (marker_fault_seen || over_fault || extra_fault || (sig_fault && !mismatch.valid)) begin
        own_due  = cycle + 1;
        own_kind = (marker_fault_seen || over_fault || extra_fault) ? ErrMmMarker : ErrMmSig;
      end
      if (over_fault) over_pending = 0;
      if (extra_fault) extra_pending = 0;
      if (marker_fault_seen) n_marker_bad++;
      marker_fault_seen = 0;
      fault_marker_pending = 0;
      fault_marker_pending = 0;
      n_rollbacks++;
      det_at = cycle;
      acks_at = -1;
      rb = RbHalt;
      // the failed run and its failed replays, before the first commit as after it
      expect_fence = (!cond_prev && (rollbacks == MaxRetries)) || timeout_case;
      fence_due = timeout_case ? cycle + HaltAckLimit + 2 : cycle + 1;
      if (same_cycle_armed) begin
        if (!cond_prev) fail("same-cycle case without commit conditions");
        n_same_cycle++;
        same_cycle_armed = 0;
      end
      if (cond_prev) rollbacks = 0;
      rollbacks++;
    end
  endtask

  // one edge of the cores and the units around the pair
  task automatic step_models();
    // cores
    for (int r = 0; r < 2; r++) begin
      longint lim;
      lim = limit_of(r);
      mk[r] <= 1'b0;
      if (ck_free_q[r]) free_seen[r] = 1;
      case (cst[r])
        CoreRun: begin
          if (fault_over && r == Main && !halt && cnt[r] == lim && !mk[r] && !mk[1-r]
              && ep[r] == committed + 1 && ep[1-r] == committed + 1 && cst[1-r] == CoreRun) begin
            // a faulty core retires past its limit instead of ending its epoch
            fault_over   = 0;
            over_pending = 1;
            cnt[r] <= cnt[r] + 1;
          end else if (fault_marker && !halt && ep[r] == ep[1-r] && cst[1-r] == CoreRun
                       && (fault_lead ? (cnt[r] > cnt[1-r] && !close_req) : cnt[r] < cnt[1-r])
                       && cnt[r] < lim && !mk[r] && !mk[1-r]) begin
            // a faulty core ends its epoch below its limit
            fault_marker = 0;
            fault_marker_pending = 1;
            end_marker(r);
          end else if (halt) begin
            cst[r] = CoreHalt;
            ack_wait[r] = 1 + (rnd() % ack_max);
          end else if (cnt[r] == lim && !mk[r]) begin
            end_marker(r);
          end else if (wfi_at == cnt[r] && cnt[r] < lim) begin
            wfi_hit[r] = 1;
            if (close_req) begin
              end_marker(r);
            end
          end else if (cnt[r] < lim && !mk[r]) begin
            longint n;
            n = (rnd() % 100 < speed[r]) ? 1 + (rnd() % 2) : 0;
            if (cnt[r] + n > lim) n = lim - cnt[r];
            if (block_at > cnt[r] && cnt[r] + n > block_at) n = block_at - cnt[r];
            if (wfi_at > cnt[r] && cnt[r] + n > wfi_at) n = wfi_at - cnt[r];
            if (block_at == cnt[r]) n = 0;
            cnt[r] <= cnt[r] + n;
            if (lim_of.exists(ep[r])) begin
              if (lim < lim_of[ep[r]]) lim_of[ep[r]] = lim;
            end else begin
              lim_of[ep[r]] = lim;
            end
          end
        end
        CoreWait: begin
          // the limit of the marker cycle and of the cycle after it is still that of the ended
          // epoch (rule K4)
          if (fault_extra && r == Chk && !halt && !mk[r] && lim == cnt[r]) begin
            // a faulty checker sends a second marker before its new limit
            fault_extra   = 0;
            extra_pending = 1;
            mk[r] <= 1'b1;
          end else if (halt) begin
            cst[r] = CoreHalt;
            ack_wait[r] = 1 + (rnd() % ack_max);
          end else if (lim > cnt[r] && !mk[r] && !mk_prev[r]) begin
            if (!free_seen[r] && committed < ep[r] - 1)
              fail($sformatf("core %0d got a limit with no free checkpoint buffer", r));
            if (lim_of.exists(ep[r]) && lim_of[ep[r]] != lim)
              fail($sformatf(
                   "core %0d limit %0d for epoch %0d, partner had %0d", r, lim, ep[r], lim_of[ep[r]]
                   ));
            lim_of[ep[r]] = lim;
            budget_used[ep[r]] = cfg.budget;
            cst[r] = CoreRun;
          end
        end
        default: begin
          if (ack_wait[r] > 0) begin
            ack_wait[r]--;
            if (ack_wait[r] == 0 && !no_ack[r]) ack[r] <= 1'b1;
          end
        end
      endcase
    end

    // checkpoint streams, one word a cycle with gaps
    for (int r = 0; r < 2; r++) begin
      if (!ck_block && !ck_full[r] && ck_queue[r].size() != 0
          && (rnd() % 100) < (env_slow ? 50 : 90)) begin
        ck_fill[r]++;
        if (ck_fill[r] == CkptWords) begin
          ck_full[r]  = 1;
          ck_fill[r]  = 0;
          ck_epoch[r] = ck_queue[r].pop_front();
        end
      end
      if (free_hold[r] > 0) free_hold[r]--;
      else if (rnd() % 500 == 0) free_hold[r] = rnd() % 300;
      ck_free_q[r] <= !ck_full[r] && ck_fill[r] == 0 && free_hold[r] == 0;
    end
    ck_block = 0;

    // signatures once both checkpoints are in
    if (done_hold > 0) done_hold--;
    if (ck_full[Main] && ck_full[Chk] && !sig_armed) begin
      sig_armed = 1;
      done_hold = (rnd() % 4 == 0) ? rnd() % 30 : 0;
      sig_delay = (rnd() % 4 == 0) ? rnd() % 60 : rnd() % 4;
    end
    if (sig_armed) begin
      if (sig_delay == 0) begin
        cmp.sig_valid <= 1'b1;
        cmp.sig_epoch <= e16(ck_epoch[Main]);
        cmp.sig_equal <= !sig_bad_next;
        if (!sig_bad_next) sig_seen[ck_epoch[Main]] = 1;
        sig_delay = -1;
      end else if (sig_delay > 0) begin
        sig_delay--;
      end
    end

    // oldest unmatched main record
    begin
      bit found;
      found = 0;
      cmp.pend_valid <= 1'b0;
      for (int e = committed + 1; e <= committed + 3; e++) begin
        if (!found && pend_until.exists(e) && pend_until[e] > cycle) begin
          found = 1;
          cmp.pend_valid <= 1'b1;
          cmp.pend_epoch <= e16(e);
        end
      end
    end

    // gather register
    if (gather_left > 0) begin
      gather_left--;
      if (gather_left == 0) gather_valid <= 1'b0;
    end

    // captures answer the cores after a halt
    for (int r = 0; r < 2; r++) begin
      if (idle_left[r] > 0) begin
        idle_left[r]--;
        if (idle_left[r] == 0) begin
          if (r == Main) main_idle <= 1'b1;
          else chk_idle <= 1'b1;
        end
      end
    end

    // restore
    restore_done <= 1'b0;
    restore_err  <= 1'b0;
    if (cycle + 1 == rs_done_at) begin
      if (restore_fail) begin
        restore_err <= 1'b1;
      end else begin
        restore_done <= 1'b1;
        // the last word carries the count of the committed epoch
        cnt[Main] <= has_end(Main, committed) ? end_cnt[Main][committed] : 0;
        cnt[Chk] <= has_end(Chk, committed) ? end_cnt[Chk][committed] : 0;
      end
    end
  endtask

  task automatic end_marker(int r);
    mk[r] <= 1'b1;
    cst[r] = CoreWait;
    wfi_hit[r] = 0;
    end_cnt[r][ep[r]] = cnt[r];
    if (r == Main) begin
      flush_seen[ep[r]]   = 0;
      // each condition is sometimes the last one to arrive
      pend_until[ep[r]]   = cycle + ((rnd() % 4 == 0) ? 60 + rnd() % 200 : rnd() % 40);
      pend_until[ep[r]+1] = cycle + (rnd() % 60);
      if (rnd() % 2) begin
        gather_valid <= 1'b1;
        gather_epoch <= e16(ep[r]);
        gather_left = (rnd() % 4 == 0) ? 60 + rnd() % 150 : 2 + rnd() % 5;
      end
    end
    if (has_end(1 - r, ep[r]) && end_cnt[1-r][ep[r]] != cnt[r] && !fault_marker_pending)
      fail($sformatf("marker counts %0d and %0d for epoch %0d", end_cnt[1-r][ep[r]], cnt[r], ep[r]
           ));
    ck_queue[r].push_back(ep[r]);
    free_seen[r] = ck_free_q[r];
    ep[r] = ep[r] + 1;
  endtask

  // epoch end checks against the close that was asked for
  task automatic check_ends();
    for (int e = 1; e <= committed; e++) begin
      if (has_end(Main, e) && has_end(Main, e - 1) && budget_used.exists(e)) begin
        longint len;
        len = end_cnt[Main][e] - end_cnt[Main][e-1];
        if (len > budget_used[e] && !budget_changed.exists(e))
          fail($sformatf("epoch %0d ran %0d past its budget", e, len));
        if (!triggered.exists(e) && !triggered.exists(e - 1) && !budget_changed.exists(e)) begin
          n_exact++;
          if (len != budget_used[e])
            fail($sformatf("epoch %0d ended after %0d, budget %0d", e, len, budget_used[e]));
        end
        if (margin_bound.exists(e) && end_cnt[Main][e] > margin_bound[e])
          fail($sformatf(
               "epoch %0d ended at %0d past margin %0d", e, end_cnt[Main][e], margin_bound[e]));
        if (front_at.exists(e) && end_cnt[Main][e] != front_at[e])
          fail($sformatf(
               "epoch %0d ended at %0d, front close at %0d", e, end_cnt[Main][e], front_at[e]));
        budget_used.delete(e);
      end
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_models();
    end else begin
      cycle++;
      check_edge();
      check_rollback();

      if (discard) begin
        // the pair state behind the epoch is dropped
        for (int r = 0; r < 2; r++) begin
          ck_queue[r].delete();
          ck_fill[r] = 0;
          ck_full[r] = 0;
          ck_free_q[r] <= 1'b1;
        end
        sig_armed = 0;
        ck_block  = 1;
        cmp.sig_valid <= 1'b0;
        pend_until.delete();
        gather_valid <= 1'b0;
        gather_left = 0;
        main_idle <= 1'b0;
        chk_idle  <= 1'b0;
        idle_left[Main] = 2 + rnd() % 4;
        idle_left[Chk]  = 2 + rnd() % 4;
        for (int e = committed + 1; e <= committed + 4; e++) begin
          end_cnt[Main].delete(e);
          end_cnt[Chk].delete(e);
          flush_seen.delete(e);
          sig_seen.delete(e);
          budget_used.delete(e);
        end
        for (int e = committed + 2; e <= committed + 5; e++) begin
          lim_of.delete(e);
        end
      end

      if (restart && !fenced) begin
        for (int r = 0; r < 2; r++) begin
          cst[r] = CoreRun;
          ack[r] <= 1'b0;
          ep[r] = committed + 1;
          wfi_hit[r] = 0;
        end
        if (limit_main !== limit_chk) fail("restart with different limits");
        if (lim_of.exists(committed + 1) && longint'(limit_main) != lim_of[committed+1])
          fail($sformatf(
               "restart limit %0d, oldest discarded epoch had %0d", limit_main, lim_of[committed+1]
               ));
      end

      step_models();
      check_ends();
      mk_prev[Main] = mk[Main];
      mk_prev[Chk] = mk[Chk];
    end
  end

  // scenario helpers, all at the falling edge
  task automatic wait_commits(int n);
    int target;
    int guard;
    target = n_commits + n;
    guard  = 0;
    while (n_commits < target && guard < 20000) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 20000) fail("no progress while waiting for commits");
  endtask

  task automatic wait_running();
    while (halt || rb != RbIdle) @(negedge clk);
  endtask

  task automatic detect_once(int kind);
    @(negedge clk);
    if (kind == 0) begin
      mismatch.valid = 1'b1;
      mismatch.kind  = ErrMmData;
    end else if (kind == 1) begin
      mismatch.valid = 1'b1;
      mismatch.kind  = ErrTimeout;
    end else begin
      uncorr = 1'b1;
    end
    @(negedge clk);
    mismatch = '0;
    uncorr   = 1'b0;
  endtask

  task automatic wait_rollback_end();
    int guard;
    guard = 0;
    @(negedge clk);
    while ((halt || rb != RbIdle) && rb != RbFenced && guard < 2000) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 2000) fail("rollback did not end");
  endtask

  task automatic pulse_margin(int which);
    int e;
    e = ep[Main];
    if (ep[Chk] == e && e == committed + 1 && cst[Main] == CoreRun && cst[Chk] == CoreRun) begin
      margin_bound[e] = max2(cnt[Main], cnt[Chk]) + CloseMargin;
      n_margin++;
    end
    for (int d = e - 1; d <= e + 1; d++) triggered[d] = 1;
    case (which)
      0: close_margin = 1'b1;
      1: wm_close = 1'b1;
      2: reclaim_close = 1'b1;
      default: irq_close = 1'b1;
    endcase
    @(negedge clk);
    close_margin = 1'b0;
    wm_close = 1'b0;
    reclaim_close = 1'b0;
    irq_close = 1'b0;
  endtask

  // the main core stops at a refused write and the checker cannot pass it
  task automatic front_close(bit device);
    longint x;
    longint start;
    bit ended;
    int guard;
    int e;
    x = max2(cnt[Main], cnt[Chk]) + 8 + rnd() % 40;
    block_at = x;
    guard = 0;
    while (cnt[Main] != x && guard < 3000 && !halt) begin
      @(negedge clk);
      guard++;
    end
    // the refusal comes from a registered request, a cycle after the core presents it
    if (cnt[Main] == x && !halt) @(negedge clk);
    e = ep[Main];
    for (int d = e - 1; d <= e + 1; d++) triggered[d] = 1;
    start = (e == 0) ? 0 : (has_end(Main, e - 1) ? end_cnt[Main][e-1] : -1);
    if (cnt[Main] == x && cst[Main] == CoreRun && start >= 0 && x > start) begin
      front_at[e] = x;
      n_front++;
    end
    if (device) close_front = 1'b1;
    else refuse = 1'b1;
    guard = 0;
    ended = main_ended(e);
    while (!ended && guard < 1000 && !halt) begin
      @(negedge clk);
      guard++;
      ended = main_ended(e);
    end
    repeat (rnd() % 20) @(negedge clk);
    refuse = 1'b0;
    close_front = 1'b0;
    block_at = -1;
  endtask

  // both cores wait in wfi at one count until a close is requested
  task automatic wfi_close(bit first_only);
    longint w;
    bit ended;
    int guard;
    int e;
    w = max2(cnt[Main], cnt[Chk]) + 10 + rnd() % 40;
    wfi_at = w;
    guard = 0;
    while (!(wfi_hit[Main] && wfi_hit[Chk]) && !(first_only && (wfi_hit[Main] || wfi_hit[Chk]))
           && guard < 3000 && !halt) begin
      @(negedge clk);
      guard++;
      if (cnt[Main] > w) break;
    end
    e = ep[Main];
    for (int d = e - 1; d <= e + 1; d++) triggered[d] = 1;
    if ((wfi_hit[Main] && wfi_hit[Chk]) || (first_only && (wfi_hit[Main] || wfi_hit[Chk]))) begin
      irq_close = 1'b1;
      @(negedge clk);
      irq_close = 1'b0;
      guard = 0;
      ended = main_ended(e) && chk_ended(e);
      while (!ended && guard < 3000 && !halt) begin
        @(negedge clk);
        guard++;
        ended = main_ended(e) && chk_ended(e);
      end
      if (!halt) begin
        if (!has_end(Main, e) || end_cnt[Main][e] != w || end_cnt[Chk][e] != w)
          fail($sformatf("wfi at %0d did not end epoch %0d there", w, e));
        else n_wfi++;
      end
    end
    wfi_at = -1;
  endtask

  task automatic set_budget(int b);
    for (int d = ep[Main] - 2; d <= ep[Main] + 3; d++) budget_changed[d] = 1;
    cfg.budget = BudgetW'(b);
  endtask

  // a detection in the cycle the commit is decided
  task automatic commit_and_mismatch();
    int guard;
    commit_defer = 1'b1;
    guard = 0;
    while (guard < 5000) begin
      bit ready;
      @(negedge clk);
      guard++;
      ready = has_end(Main, committed + 1) && has_end(Chk, committed + 1) && ckpt_done &&
          sig_seen.exists(committed + 1) && !cmp.pend_valid && !gather_valid && !halt;
      if (ready) break;
    end
    repeat (2) @(negedge clk);
    same_cycle_armed = 1;
    commit_defer = 1'b0;
    mismatch.valid = 1'b1;
    mismatch.kind = ErrMmAddr;
    @(negedge clk);
    mismatch = '0;
    wait_rollback_end();
  endtask

  // fence, reset of the cores, clear
  task automatic clear_fence();
    repeat (5) @(negedge clk);
    if (!fenced) fail("expected a fenced pair");
    if (retire_ok_main || retire_ok_chk) fail("retire allowed while fenced");
    for (int r = 0; r < 2; r++) begin
      cst[r] = CoreRun;
      cnt[r] = 0;
      ack[r] = 1'b0;
      ep[r]  = 0;
      end_cnt[r].delete();
      wfi_hit[r] = 0;
    end
    no_ack[Main] = 0;
    no_ack[Chk] = 0;
    restore_fail = 0;
    timeout_case = 0;
    committed = -1;
    lim_of.delete();
    start_of.delete();
    lim_of[0]   = 0;
    start_of[0] = 0;
    flush_seen.delete();
    sig_seen.delete();
    budget_used.delete();
    rollbacks   = 0;
    fence_clear = 1'b1;
    @(negedge clk);
    fence_clear = 1'b0;
    if (fenced || halt || limit_main != 0 || limit_chk != 0 || epoch_main != 0)
      fail("fence clear did not start the pair as after reset");
    rb = RbIdle;
  endtask

  // unequal reset checkpoints, then a mismatch and an uncorrectable error while the commit of
  // the reset checkpoint is held back
  // a detection halts the pair within 5,000 cycles
  task automatic expect_halt(string what);
    int guard;
    guard = 0;
    while (!halt && guard < 5000) begin
      @(negedge clk);
      guard++;
    end
    if (!halt) fail(what);
  endtask

  // the reset checkpoints fail to compare every time: the first detection is the failure of
  // the first run, and each restart with no restore words is a replay of it, so the pair is
  // fenced at the detection after the last allowed replay
  task automatic first_epoch_failures();
    int restarts;
    if (committed >= 0) fail("first epoch case after a commit");
    restarts = n_no_restore;
    sig_bad_next = 1;
    expect_halt("unequal reset checkpoints not detected");
    if (halt) n_sig_bad++;
    wait_rollback_end();
    sig_bad_next = 0;
    if (fenced || retries != 2'd1) fail($sformatf("first failure left retries %0d", retries));
    commit_defer = 1'b1;
    for (int i = 2; i <= MaxRetries + 1; i++) begin
      repeat (3 + rnd() % 120) @(negedge clk);
      if (committed >= 0) fail("reset checkpoint committed under deferral");
      detect_once((i % 2 == 0) ? 0 : 2);
      wait_rollback_end();
      if (i <= MaxRetries && (fenced || retries != 2'(i)))
        fail($sformatf("failure %0d before the first commit left retries %0d, fenced %0b", i,
                       retries, fenced));
    end
    if (!fenced)
      fail($sformatf("failure %0d before the first commit did not fence", MaxRetries + 1));
    if (n_no_restore - restarts != MaxRetries)
      fail($sformatf("%0d restarts with no restore words before the fence, expected %0d",
                     n_no_restore - restarts, MaxRetries));
    commit_defer = 1'b0;
  endtask

  task automatic mid_reset();
    @(negedge clk);
    repeat (rnd() % 5) #1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    block_at = -1;
    wfi_at = -1;
    rst_n = 1'b1;
    // first cycle after release
    #1;
    if (limit_main != 0 || limit_chk != 0 || halt || commit || epoch_main != 0 || fenced)
      fail("outputs not at their reset values after reset");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng = 64'(seed);
    errors = 0;
    cycle = 0;
    max_restart = 0;
    n_rollbacks = 0;
    n_fences = 0;
    n_commits = 0;
    n_same_cycle = 0;
    n_wfi = 0;
    n_front = 0;
    n_margin = 0;
    n_exact = 0;
    n_sig_bad = 0;
    n_marker_bad = 0;
    n_no_restore = 0;
    n_late_ok = 0;
    prev_limit[Main] = 0;
    prev_limit[Chk] = 0;
    prev_cnt[Main] = 0;
    prev_cnt[Chk] = 0;
    prev2_cnt[Main] = 0;
    prev2_cnt[Chk] = 0;
    prev_restart = 0;
    prev2_restart = 0;
    fault_marker = 0;
    fault_lead = 0;
    fault_over = 0;
    over_pending = 0;
    over_seen = 0;
    over_seen2 = 0;
    mk_prev[Main] = 0;
    mk_prev[Chk] = 0;
    mk_ok_prev = 0;
    fault_extra = 0;
    extra_pending = 0;
    own_due = -1;
    own_kind = ErrNone;
    n_own = 0;
    marker_fault_seen = 0;
    same_cycle_armed = 0;
    block_at = -1;
    wfi_at = -1;
    no_ack[Main] = 0;
    no_ack[Chk] = 0;
    speed[Main] = 70;
    speed[Chk] = 70;
    sig_bad_next = 0;
    env_slow = 0;
    restore_fail = 0;
    ack_max = 8;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.budget = BudgetW'(64);
    fence_clear = 1'b0;
    refuse = 1'b0;
    close_front = 1'b0;
    close_margin = 1'b0;
    wm_close = 1'b0;
    reclaim_close = 1'b0;
    irq_close = 1'b0;
    mismatch = '0;
    commit_defer = 1'b0;
    uncorr = 1'b0;
    fatal = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // detections before the first commit restart without restore, and the fourth fences
    first_epoch_failures();
    clear_fence();
    wait_commits(2);

    // normal epochs by budget, cores at different speeds
    wait_commits(6);
    speed[Chk]  = 95;
    speed[Main] = 40;
    wait_commits(4);
    speed[Chk] = 30;
    speed[Main] = 95;
    env_slow = 1;
    wait_commits(4);
    env_slow = 0;
    speed[Main] = 70;
    speed[Chk] = 70;

    // conditions in random order, with commit deferral
    for (int i = 0; i < 6; i++) begin
      fork
        begin
          repeat (rnd() % 200) @(negedge clk);
          commit_defer = 1'b1;
          repeat (rnd() % 60) @(negedge clk);
          commit_defer = 1'b0;
        end
        wait_commits(1);
      join
    end

    // each close
    set_budget(400);
    wait_commits(2);
    for (int i = 0; i < 21; i++) begin
      int pick;
      wait_running();
      repeat (rnd() % 60) @(negedge clk);
      pick = i % 7;
      case (pick)
        0, 1, 2, 3: pulse_margin(pick);
        4: front_close(0);
        5: front_close(1);
        default: begin
          // the main core alone waits in wfi when the close comes
          speed[Chk] = (i % 2) ? 25 : 70;
          wfi_close(i % 2);
          speed[Chk] = 70;
        end
      endcase
      wait_commits(1);
    end

    // rollback by each detection, acks as late as the budget allows
    ack_max = 11;
    set_budget(200);
    for (int i = 0; i < 9; i++) begin
      wait_running();
      wait_commits(1);
      repeat (rnd() % 400) @(negedge clk);
      detect_once(i % 3);
      wait_rollback_end();
    end

    // bad signatures
    wait_running();
    sig_bad_next = 1;
    expect_halt("unequal signatures not detected");
    if (halt) n_sig_bad++;
    wait_rollback_end();
    while (rb != RbIdle || halt) @(negedge clk);
    sig_bad_next = 0;
    wait_commits(2);

    // marker counts that differ
    wait_running();
    wait_commits(1);
    fault_marker = 1;
    expect_halt("unequal marker counts not detected");
    wait_rollback_end();
    wait_commits(2);

    // an early end ahead of the partner with no close requested is an upset, not a wfi end
    wait_running();
    wait_commits(1);
    fault_marker = 1;
    fault_lead   = 1;
    expect_halt("early end without a close request not detected");
    wait_rollback_end();
    fault_marker = 0;
    fault_lead   = 0;
    wait_commits(2);

    // a core that retires past its limit
    wait_running();
    wait_commits(1);
    fault_over = 1;
    expect_halt("count above the limit not detected");
    wait_rollback_end();
    fault_over = 0;
    wait_commits(2);

    // a second marker before a new limit
    wait_running();
    wait_commits(1);
    fault_extra = 1;
    expect_halt("second marker before a new limit not detected");
    wait_rollback_end();
    fault_extra = 0;
    wait_commits(2);

    // commit and mismatch in the same cycle
    for (int i = 0; i < 4; i++) begin
      wait_running();
      commit_and_mismatch();
      wait_commits(1);
    end

    // three failed replays of one epoch, then fence
    set_budget(1000);
    wait_running();
    wait_commits(1);
    for (int i = 0; i < MaxRetries; i++) begin
      wait_running();
      repeat (5 + rnd() % 20) @(negedge clk);
      detect_once(0);
      wait_rollback_end();
    end
    // a commit in the detection cycle resets the count, so this one does not fence
    if (retries != 2'(MaxRetries)) fail("retries not at the limit");
    wait_running();
    commit_and_mismatch();
    if (fenced || retries != 2'd1) fail("commit in the detection cycle did not reset the retries");
    for (int i = 1; i <= MaxRetries; i++) begin
      wait_running();
      repeat (5 + rnd() % 20) @(negedge clk);
      if (i < MaxRetries && retries != 2'(i))
        fail($sformatf("retries %0d before failure %0d", retries, i));
      detect_once(0);
      wait_rollback_end();
    end
    clear_fence();
    set_budget(100);
    wait_commits(3);

    // halt not acknowledged
    no_ack[Chk]  = 1;
    timeout_case = 1;
    detect_once(1);
    wait_rollback_end();
    clear_fence();
    wait_commits(2);

    // uncorrectable checkpoint during restore
    restore_fail = 1;
    detect_once(0);
    wait_rollback_end();
    clear_fence();
    wait_commits(2);

    // fatal error in committed state
    wait_running();
    repeat (rnd() % 50) @(negedge clk);
    fatal = 1'b1;
    expect_fence = 1;
    @(negedge clk);
    fatal = 1'b0;
    repeat (2) @(negedge clk);
    if (!fenced || !halt) fail("fatal error did not fence");
    rb = RbFenced;
    n_fences++;
    clear_fence();
    wait_commits(2);

    // reset in mid-epoch, then a normal run
    repeat (20 + rnd() % 40) @(negedge clk);
    mid_reset();
    wait_commits(3);
    wait_running();
    repeat (rnd() % 100) @(negedge clk);
    detect_once(0);
    wait_rollback_end();
    wait_commits(3);

    if (n_same_cycle == 0 || n_wfi == 0 || n_front == 0 || n_margin == 0 || n_exact == 0
        || n_fences < 5 || n_sig_bad < 2 || n_marker_bad < 2 || n_no_restore < 2 || n_own < 5)
        begin
      fail($sformatf(
           "coverage hole: same %0d wfi %0d front %0d margin %0d exact %0d fences %0d no restore %0d",
           n_same_cycle,
           n_wfi,
           n_front,
           n_margin,
           n_exact,
           n_fences,
           n_no_restore
           ));
    end
    $display(
        "commits %0d rollbacks %0d (signature %0d, marker %0d, no restore %0d) fences %0d same-cycle %0d wfi %0d front %0d margin %0d exact %0d late retire %0d max restart %0d cycles",
        n_commits, n_rollbacks, n_sig_bad, n_marker_bad, n_no_restore, n_fences, n_same_cycle,
        n_wfi, n_front, n_margin, n_exact, n_late_ok, max_restart);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", Watchdog);
  end

endmodule
