`include "eb_assert.svh"

module eb_top
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // core ports, core 2p is the main core of pair p and 2p+1 its checker
    input  core_req_t [NumCores-1:0] core_req_i,
    output core_rsp_t [NumCores-1:0] core_rsp_o,
    input  ctrl_in_t  [NumCores-1:0] ctrl_i,
    output ctrl_out_t [NumCores-1:0] ctrl_o,

    // manager port
    output mgr_req_t mgr_req_o,
    input  mgr_rsp_t mgr_rsp_i,

    // registers
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

    // interrupts and escalation
    input  logic [ NumIrqs-1:0] irq_i,
    output logic [NumPairs-1:0] nmi_o,
    output logic                fault_no
);

  // internal reset; the core-port ready registers leave reset a cycle ahead of the logic they
  // serve, so that they accept in the first cycle after the release
  logic rst_n;
  logic early_rst_n;

  eb_rst_sync u_rst_sync (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rst_no      (rst_n),
      .early_rst_no(early_rst_n)
  );

  // configuration
  pair_cfg_t [NumPairs-1:0] pair_cfg;
  logic [NumPairs-1:0] fence_clear;
  logic [NumPairs-1:0] enable_next;
  logic [NumPairs-1:0] fence_clear_next;
  fw_table_t fw;
  inj_cfg_t inj;
  logic inj_done;
  regwin_rsp_t ras_rsp;
  pair_stat_t [NumPairs-1:0] pair_stat;

  // store buffer
  logic [NumPairs-1:0] sb_head_valid;
  sb_head_t [NumPairs-1:0] sb_head;
  logic [NumPairs-1:0] sb_perm;
  logic [NumPairs-1:0] sb_wr_valid;
  sb_wr_t [NumPairs-1:0] sb_wr;
  logic [NumPairs-1:0] sb_wr_ready;
  line_addr_t [NumPairs-1:0] sb_wr_line;
  epoch_t [NumPairs-1:0] sb_wr_epoch;
  logic [NumPairs-1:0] sb_wr_ready_next;
  line_addr_t [NumPairs-1:0] sb_wr_line_next;
  epoch_t [NumPairs-1:0] sb_wr_epoch_next;
  logic [NumPairs-1:0] refuse;
  refuse_e [NumPairs-1:0] refuse_reason;
  logic [NumPairs-1:0] flush;
  logic [NumPairs-1:0] gather_valid;
  epoch_t [NumPairs-1:0] gather_epoch;
  logic sbuf_inj_done;

  // epoch outcome
  logic [NumPairs-1:0] commit;
  epoch_t [NumPairs-1:0] commit_epoch;
  logic [NumPairs-1:0] discard;
  logic [NumPairs-1:0] active;

  // quota
  logic [NumPairs-1:0][2:0] may_alloc;
  logic [NumPairs-1:0][2:0] may_borrow;
  logic [NumPairs-1:0] wm_close;
  logic [NumPairs-1:0] reclaim_close;
  line_cnt_t [NumPairs-1:0] lines;
  alloc_evt_t alloc_evt;
  free_evt_t free_evt;

  // fwd
  logic [NumPairs-1:0] rd_req_valid;
  rd_req_t [NumPairs-1:0] rd_req;
  logic [NumPairs-1:0] rd_req_ready;
  logic [NumPairs-1:0] rd_rsp_valid;
  rd_rsp_t [NumPairs-1:0] rd_rsp;
  logic [NumPairs-1:0] rd_rsp_ready;
  logic fwd_lk_valid;
  fwd_lookup_t fwd_lk;
  logic fwd_lk_ready;
  logic fwd_ov_valid;
  fwd_overlay_t fwd_ov;
  logic fwd_unpin_valid;
  trk_t fwd_unpin;
  logic [NumPairs-1:0] frd_valid;
  mrd_req_t [NumPairs-1:0] frd;
  logic [NumPairs-1:0] frd_ready;
  logic frd_rsp_valid;
  pair_t frd_rsp_pair;
  mrd_rsp_t frd_rsp;
  logic frd_rsp_deny;

  // drain
  logic [NumPairs-1:0] drain_avail;
  drain_cand_t [NumPairs-1:0] drain_cand;
  logic drain_pick_valid;
  pair_t drain_pick;
  logic drain_pick_ready;
  logic drain_line_valid;
  drain_line_t drain_line;
  logic drain_line_ready;
  logic drain_free_valid;
  line_idx_t drain_free;
  logic [NumPairs-1:0][DrainIncW-1:0] drained;

  // control port inputs, registered
  ctrl_in_t [NumCores-1:0] ctrl_reg;
  logic [NumCores-1:0] ckpt_held;

  // checkpoint store
  logic [NumCores-1:0] ckpt_valid;
  ckpt_word_t [NumCores-1:0] ckpt_data;
  logic [NumCores-1:0] ckpt_ready;
  logic [NumCores-1:0] ckpt_free;
  logic [NumPairs-1:0] ckpt_done;
  logic [NumPairs-1:0] restore_start;
  logic [NumPairs-1:0] restore_next;
  logic [NumCores-1:0] restore_valid;
  ckpt_word_t [NumCores-1:0] restore_data;
  logic [NumPairs-1:0] restore_done;
  logic [NumPairs-1:0] restore_err;
  logic ckpt_inj_done;

  // device accesses
  line_cnt_t [NumPairs-1:0] undrained;
  logic [NumPairs-1:0] dwr_valid;
  mwr_req_t [NumPairs-1:0] dwr;
  logic [NumPairs-1:0] dwr_ready;
  logic [NumPairs-1:0] dwr_rsp_valid;
  mwr_rsp_t dwr_rsp;
  logic [NumPairs-1:0] ird_valid;
  mrd_req_t [NumPairs-1:0] ird;
  logic [NumPairs-1:0] ird_ready;
  logic ird_rsp_valid;
  pair_t ird_rsp_pair;
  mrd_rsp_t ird_rsp;
  logic ird_rsp_deny;
  logic [NumPairs-1:0] lock_req;
  line_addr_t [NumPairs-1:0] lock_line;
  logic [NumPairs-1:0] lock_release;
  logic [NumPairs-1:0] lock_held;
  logic [NumPairs-1:0] res_set;
  line_addr_t [NumPairs-1:0] res_line;
  logic [NumPairs-1:0] res_clear;
  logic [NumPairs-1:0] res_valid;
  line_addr_t [NumPairs-1:0] res_held_line;
  logic [NumPairs-1:0] lock_defer;

  // per-pair state
  logic [NumPairs-1:0] halt;
  logic [NumPairs-1:0] fenced;
  logic [NumPairs-1:0] restoring;
  logic [NumPairs-1:0][1:0] retries;
  epoch_t [NumPairs-1:0] epoch;
  logic [NumPairs-1:0] pair_inj_done;

  // error events towards the ras unit
  err_evt_t [NumPairs-1:0] main_err;
  err_evt_t [NumPairs-1:0] chk_err;
  err_evt_t [NumPairs-1:0] mismatch;
  err_evt_t [NumPairs-1:0] cmp_ecc;
  err_evt_t [NumPairs-1:0] epoch_err;
  err_evt_t [NumPairs-1:0] epoch_mismatch;
  err_evt_t sbuf_ecc;
  err_evt_t [NumPairs-1:0] ckpt_ecc;
  err_evt_t drain_err;
  err_evt_t fwd_err;
  err_evt_t [NumPairs-1:0] io_err;
  regwin_req_t ras_req;

  // the lock is only shown in the registers
  // verilator lint_off UNUSEDSIGNAL
  logic locked;
  // verilator lint_on UNUSEDSIGNAL

  // interrupt delivery
  irq_route_t [NumIrqs-1:0] irq_route;
  epoch_view_t [NumPairs-1:0] view;
  logic [NumPairs-1:0] restart_next;
  count_t [NumCores-1:0] core_retired;
  count_t [NumCores-1:0] core_limit;
  logic [NumPairs-1:0] irq_valid;
  irq_id_t [NumPairs-1:0] irq_id;
  count_t [NumPairs-1:0] irq_count;
  logic [NumPairs-1:0] irq_close;
  logic [NumPairs-1:0] front_hold;
  logic [NumPairs-1:0] read_behind;
  logic [NumPairs-1:0] irq_fatal;
  logic irq_inj_done;
  logic ras_irq;
  pair_t ras_pair;
  err_evt_t irq_ecc;

  // registers
  eb_csr u_csr (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .apb_req_i         (apb_req_i),
      .apb_rsp_o         (apb_rsp_o),
      .pair_cfg_o        (pair_cfg),
      .fence_clear_o     (fence_clear),
      .enable_next_o     (enable_next),
      .fence_clear_next_o(fence_clear_next),
      .fw_o              (fw),
      .irq_route_o       (irq_route),
      .locked_o          (locked),
      .inj_o             (inj),
      .inj_done_i        (inj_done),
      .ras_req_o         (ras_req),
      .ras_rsp_i         (ras_rsp),
      .pair_stat_i       (pair_stat)
  );

  // store buffer ecc: uncorrectable in an open line rolls the owner back, in a committed line it
  // is fatal for the owner
  logic [NumPairs-1:0] sbuf_uncorr;
  logic [NumPairs-1:0] sbuf_fatal;

  assign inj_done = sbuf_inj_done || ckpt_inj_done || (|pair_inj_done) || irq_inj_done;

  // pairs
  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    eb_pair #(
        .Pair(pair_t'(p))
    ) u_pair (
        .clk_i               (clk_i),
        .rst_ni              (rst_n),
        .early_rst_ni        (early_rst_n),
        .enable_next_i       (enable_next[p]),
        .fence_clear_next_i  (fence_clear_next[p]),
        .main_req_i          (core_req_i[2*p]),
        .main_rsp_o          (core_rsp_o[2*p]),
        .chk_req_i           (core_req_i[2*p+1]),
        .chk_rsp_o           (core_rsp_o[2*p+1]),
        .ctrl_main_i         (ctrl_reg[2*p]),
        .ctrl_chk_i          (ctrl_reg[2*p+1]),
        .ctrl_main_o         (ctrl_o[2*p]),
        .ctrl_chk_o          (ctrl_o[2*p+1]),
        .cfg_i               (pair_cfg[p]),
        .fence_clear_i       (fence_clear[p]),
        .fw_i                (fw),
        .inj_i               (inj),
        .inj_done_o          (pair_inj_done[p]),
        .sb_head_valid_o     (sb_head_valid[p]),
        .sb_head_o           (sb_head[p]),
        .sb_perm_o           (sb_perm[p]),
        .sb_wr_valid_o       (sb_wr_valid[p]),
        .sb_wr_o             (sb_wr[p]),
        .sb_wr_ready_i       (sb_wr_ready[p]),
        .sb_wr_line_i        (sb_wr_line[p]),
        .sb_wr_epoch_i       (sb_wr_epoch[p]),
        .sb_wr_ready_next_i  (sb_wr_ready_next[p]),
        .sb_wr_line_next_i   (sb_wr_line_next[p]),
        .sb_wr_epoch_next_i  (sb_wr_epoch_next[p]),
        .refuse_i            (refuse[p]),
        .refuse_reason_i     (refuse_reason[p]),
        .flush_o             (flush[p]),
        .gather_valid_i      (gather_valid[p]),
        .gather_epoch_i      (gather_epoch[p]),
        .rd_req_valid_o      (rd_req_valid[p]),
        .rd_req_o            (rd_req[p]),
        .rd_req_ready_i      (rd_req_ready[p]),
        .rd_rsp_valid_i      (rd_rsp_valid[p]),
        .rd_rsp_i            (rd_rsp[p]),
        .rd_rsp_ready_o      (rd_rsp_ready[p]),
        .undrained_i         (undrained[p]),
        .dwr_valid_o         (dwr_valid[p]),
        .dwr_o               (dwr[p]),
        .dwr_ready_i         (dwr_ready[p]),
        .dwr_rsp_valid_i     (dwr_rsp_valid[p]),
        .dwr_rsp_i           (dwr_rsp),
        .ird_valid_o         (ird_valid[p]),
        .ird_o               (ird[p]),
        .ird_ready_i         (ird_ready[p]),
        .ird_rsp_valid_i     (ird_rsp_valid && (ird_rsp_pair == pair_t'(p))),
        .ird_rsp_i           (ird_rsp),
        .ird_rsp_deny_i      (ird_rsp_deny),
        .commit_defer_i      (lock_defer[p]),
        .lock_req_o          (lock_req[p]),
        .lock_line_o         (lock_line[p]),
        .lock_release_o      (lock_release[p]),
        .lock_held_i         (lock_held[p]),
        .res_set_o           (res_set[p]),
        .res_line_o          (res_line[p]),
        .res_clear_o         (res_clear[p]),
        .res_valid_i         (res_valid[p]),
        .res_line_i          (res_held_line[p]),
        .irq_valid_i         (irq_valid[p]),
        .irq_id_i            (irq_id[p]),
        .irq_count_i         (irq_count[p]),
        .irq_close_i         (irq_close[p]),
        .front_hold_i        (front_hold[p]),
        .read_behind_o       (read_behind[p]),
        .wm_close_i          (wm_close[p]),
        .reclaim_close_i     (reclaim_close[p]),
        .ckpt_ready_main_i   (ckpt_ready[2*p]),
        .ckpt_ready_chk_i    (ckpt_ready[2*p+1]),
        .ckpt_free_main_i    (ckpt_free[2*p]),
        .ckpt_free_chk_i     (ckpt_free[2*p+1]),
        .ckpt_done_i         (ckpt_done[p]),
        .restore_start_o     (restore_start[p]),
        .restore_next_o      (restore_next[p]),
        .restore_valid_main_i(restore_valid[2*p]),
        .restore_data_main_i (restore_data[2*p]),
        .restore_valid_chk_i (restore_valid[2*p+1]),
        .restore_data_chk_i  (restore_data[2*p+1]),
        .restore_done_i      (restore_done[p]),
        .restore_err_i       (restore_err[p]),
        .uncorr_i            (sbuf_uncorr[p]),
        .fatal_i             (sbuf_fatal[p] || irq_fatal[p]),
        .commit_o            (commit[p]),
        .commit_epoch_o      (commit_epoch[p]),
        .discard_o           (discard[p]),
        .active_o            (active[p]),
        .halt_o              (halt[p]),
        .fenced_o            (fenced[p]),
        .restoring_o         (restoring[p]),
        .retries_o           (retries[p]),
        .epoch_o             (epoch[p]),
        .view_o              (view[p]),
        .restart_next_o      (restart_next[p]),
        .main_err_o          (main_err[p]),
        .chk_err_o           (chk_err[p]),
        .mismatch_o          (mismatch[p]),
        .cmp_ecc_o           (cmp_ecc[p]),
        .epoch_err_o         (epoch_err[p]),
        .epoch_mismatch_o    (epoch_mismatch[p]),
        .io_err_o            (io_err[p])
    );

    // checkpoint streams of both cores, counts and limits for the interrupt unit
    for (genvar r = 0; r < 2; r++) begin : g_core
      eb_ctrl_in u_ctrl_in (
          .clk_i       (clk_i),
          .rst_ni      (rst_n),
          .ctrl_i      (ctrl_i[2*p+r]),
          .ckpt_ready_i(ckpt_ready[2*p+r]),
          .discard_i   (discard[p]),
          .ctrl_o      (ctrl_reg[2*p+r]),
          .ckpt_held_o (ckpt_held[2*p+r])
      );

      assign ckpt_valid[2*p+r]   = ctrl_reg[2*p+r].ckpt_valid;
      assign ckpt_data[2*p+r]    = ctrl_reg[2*p+r].ckpt_data;
      assign core_retired[2*p+r] = ctrl_reg[2*p+r].retired;
      assign core_limit[2*p+r]   = ctrl_o[2*p+r].limit;
    end

    // status towards the registers
    always_comb begin
      pair_stat[p] = '0;
      pair_stat[p].enabled = pair_cfg[p].enable;
      pair_stat[p].fenced = fenced[p];
      pair_stat[p].halted = halt[p];
      pair_stat[p].restoring = restoring[p];
      pair_stat[p].epoch = epoch[p];
      pair_stat[p].retries = retries[p];
      pair_stat[p].lines = lines[p];
      pair_stat[p].commit = commit[p];
      pair_stat[p].rollback = discard[p] && !fenced[p];
      pair_stat[p].drained = drained[p];
    end
  end

  // store buffer
  eb_sbuf u_sbuf (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .head_valid_i      (sb_head_valid),
      .head_i            (sb_head),
      .perm_i            (sb_perm),
      .wr_valid_i        (sb_wr_valid),
      .wr_i              (sb_wr),
      .wr_ready_o        (sb_wr_ready),
      .wr_line_o         (sb_wr_line),
      .wr_epoch_o        (sb_wr_epoch),
      .wr_ready_next_o   (sb_wr_ready_next),
      .wr_line_next_o    (sb_wr_line_next),
      .wr_epoch_next_o   (sb_wr_epoch_next),
      .refuse_o          (refuse),
      .refuse_reason_o   (refuse_reason),
      .flush_i           (flush),
      .gather_valid_o    (gather_valid),
      .gather_epoch_o    (gather_epoch),
      .commit_i          (commit),
      .commit_epoch_i    (commit_epoch),
      .discard_i         (discard),
      .active_i          (active),
      .may_alloc_i       (may_alloc),
      .may_borrow_i      (may_borrow),
      .alloc_o           (alloc_evt),
      .free_o            (free_evt),
      .fwd_lk_valid_i    (fwd_lk_valid),
      .fwd_lk_i          (fwd_lk),
      .fwd_lk_ready_o    (fwd_lk_ready),
      .fwd_ov_valid_o    (fwd_ov_valid),
      .fwd_ov_o          (fwd_ov),
      .fwd_unpin_valid_i (fwd_unpin_valid),
      .fwd_unpin_i       (fwd_unpin),
      .drain_avail_o     (drain_avail),
      .drain_cand_o      (drain_cand),
      .drain_pick_valid_i(drain_pick_valid),
      .drain_pick_i      (drain_pick),
      .drain_pick_ready_o(drain_pick_ready),
      .drain_line_valid_o(drain_line_valid),
      .drain_line_o      (drain_line),
      .drain_line_ready_i(drain_line_ready),
      .drain_free_valid_i(drain_free_valid),
      .drain_free_i      (drain_free),
      .undrained_o       (undrained),
      .lock_req_i        (lock_req),
      .lock_line_i       (lock_line),
      .lock_release_i    (lock_release),
      .lock_held_o       (lock_held),
      .res_set_i         (res_set),
      .res_line_i        (res_line),
      .res_clear_i       (res_clear),
      .res_valid_o       (res_valid),
      .res_line_o        (res_held_line),
      .lock_defer_o      (lock_defer),
      .inj_i             (inj),
      .inj_done_o        (sbuf_inj_done),
      .ecc_o             (sbuf_ecc),
      .ecc_uncorr_o      (sbuf_uncorr),
      .ecc_fatal_o       (sbuf_fatal)
  );

  // quota
  eb_quota u_quota (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (pair_cfg),
      .active_i       (active),
      .refuse_i       (refuse),
      .refuse_reason_i(refuse_reason),
      .alloc_i        (alloc_evt),
      .free_i         (free_evt),
      .commit_i       (commit),
      .commit_epoch_i (commit_epoch),
      .discard_i      (discard),
      .may_alloc_o    (may_alloc),
      .may_borrow_o   (may_borrow),
      .wm_close_o     (wm_close),
      .reclaim_close_o(reclaim_close),
      .lines_o        (lines)
  );

  // read forwarding
  eb_fwd u_fwd (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .req_valid_i    (rd_req_valid),
      .req_i          (rd_req),
      .req_ready_o    (rd_req_ready),
      .rsp_valid_o    (rd_rsp_valid),
      .rsp_o          (rd_rsp),
      .rsp_ready_i    (rd_rsp_ready),
      .lk_valid_o     (fwd_lk_valid),
      .lk_o           (fwd_lk),
      .lk_ready_i     (fwd_lk_ready),
      .ov_valid_i     (fwd_ov_valid),
      .ov_i           (fwd_ov),
      .unpin_valid_o  (fwd_unpin_valid),
      .unpin_o        (fwd_unpin),
      .mrd_valid_o    (frd_valid),
      .mrd_o          (frd),
      .mrd_ready_i    (frd_ready),
      .mrd_rsp_valid_i(frd_rsp_valid),
      .mrd_rsp_pair_i (frd_rsp_pair),
      .mrd_rsp_i      (frd_rsp),
      .mrd_rsp_deny_i (frd_rsp_deny),
      .discard_i      (discard),
      .err_o          (fwd_err)
  );

  // manager port
  eb_drain u_drain (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .early_rst_ni   (early_rst_n),
      .mgr_req_o      (mgr_req_o),
      .mgr_rsp_i      (mgr_rsp_i),
      .cfg_i          (pair_cfg),
      .fw_i           (fw),
      .favour_i       (reclaim_close),
      .cand_valid_i   (drain_avail),
      .cand_i         (drain_cand),
      .pick_valid_o   (drain_pick_valid),
      .pick_o         (drain_pick),
      .pick_ready_i   (drain_pick_ready),
      .line_valid_i   (drain_line_valid),
      .line_i         (drain_line),
      .line_ready_o   (drain_line_ready),
      .free_valid_o   (drain_free_valid),
      .free_o         (drain_free),
      .dwr_valid_i    (dwr_valid),
      .dwr_i          (dwr),
      .dwr_ready_o    (dwr_ready),
      .dwr_rsp_valid_o(dwr_rsp_valid),
      .dwr_rsp_o      (dwr_rsp),
      .frd_valid_i    (frd_valid),
      .frd_i          (frd),
      .frd_ready_o    (frd_ready),
      .frd_rsp_valid_o(frd_rsp_valid),
      .frd_rsp_pair_o (frd_rsp_pair),
      .frd_rsp_o      (frd_rsp),
      .frd_rsp_deny_o (frd_rsp_deny),
      .ird_valid_i    (ird_valid),
      .ird_i          (ird),
      .ird_ready_o    (ird_ready),
      .ird_rsp_valid_o(ird_rsp_valid),
      .ird_rsp_pair_o (ird_rsp_pair),
      .ird_rsp_o      (ird_rsp),
      .ird_rsp_deny_o (ird_rsp_deny),
      .drained_o      (drained),
      .err_o          (drain_err)
  );

  // checkpoint store
  eb_ckpt u_ckpt (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .early_rst_ni   (early_rst_n),
      .ckpt_valid_i   (ckpt_valid),
      .ckpt_held_i    (ckpt_held),
      .ckpt_data_i    (ckpt_data),
      .ckpt_ready_o   (ckpt_ready),
      .free_o         (ckpt_free),
      .done_o         (ckpt_done),
      .commit_i       (commit),
      .discard_i      (discard),
      .restore_start_i(restore_start),
      .restore_next_i (restore_next),
      .restore_valid_o(restore_valid),
      .restore_data_o (restore_data),
      .restore_done_o (restore_done),
      .restore_err_o  (restore_err),
      .inj_i          (inj),
      .inj_done_o     (ckpt_inj_done),
      .ecc_o          (ckpt_ecc)
  );

  // interrupts
  eb_irq u_irq (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .irq_i         (irq_i),
      .route_i       (irq_route),
      .ras_irq_i     (ras_irq),
      .ras_pair_i    (ras_pair),
      .view_i        (view),
      .restart_next_i(restart_next),
      .active_i      (active),
      .halt_i        (halt),
      .fenced_i      (fenced),
      .retired_i     (core_retired),
      .limit_i       (core_limit),
      .irq_valid_o   (irq_valid),
      .irq_id_o      (irq_id),
      .irq_count_o   (irq_count),
      .irq_close_o   (irq_close),
      .front_hold_o  (front_hold),
      .read_behind_i (read_behind),
      .inj_i         (inj),
      .inj_done_o    (irq_inj_done),
      .ecc_o         (irq_ecc),
      .fatal_o       (irq_fatal)
  );

  // error records and escalation
  // verilator lint_off PINCONNECTEMPTY
  // the window answer is taken ahead of the unit's own register, so that the csr registers it
  eb_ras u_ras (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .req_i           (ras_req),
      .rsp_o           (),
      .rsp_next_o      (ras_rsp),
      .main_err_i      (main_err),
      .chk_err_i       (chk_err),
      .mismatch_i      (mismatch),
      .cmp_ecc_i       (cmp_ecc),
      .epoch_err_i     (epoch_err),
      .epoch_mismatch_i(epoch_mismatch),
      .io_err_i        (io_err),
      .sbuf_ecc_i      (sbuf_ecc),
      .ckpt_ecc_i      (ckpt_ecc),
      .drain_err_i     (drain_err),
      .fwd_err_i       (fwd_err),
      .irq_ecc_i       (irq_ecc),
      .fatal_i         (irq_fatal),
      .nmi_o           (nmi_o),
      .fault_no        (fault_no),
      .ras_irq_o       (ras_irq),
      .ras_pair_o      (ras_pair)
  );
  // verilator lint_on PINCONNECTEMPTY

  `EB_ASSERT_CLK(DrainPickAvailable_A, drain_pick_valid |-> drain_avail[drain_pick], clk_i, rst_n)
  `EB_ASSERT_CLK(ActiveNotFenced_A, (active & fenced) == '0, clk_i, rst_n)
  `EB_ASSERT_CLK(DiscardHalts_A, (discard & ~halt) == '0, clk_i, rst_n)

  // the store buffer drops every request and result of a pair in the cycle of its discard, so no
  // line of a pair is allocated then
  for (genvar p = 0; p < NumPairs; p++) begin : g_discard_alloc
    `EB_ASSERT_CLK(NoAllocAtOwnDiscard_A,
                   !(discard[p] && alloc_evt.valid && (alloc_evt.pair == pair_t'(p))), clk_i, rst_n)
  end

endmodule
