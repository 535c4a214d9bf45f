`include "eb_assert.svh"

module eb_pair
  import eb_pkg::*;
#(
    parameter pair_t Pair = '0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic early_rst_ni,
    input logic enable_next_i,
    input logic fence_clear_next_i,

    // core ports
    input  core_req_t main_req_i,
    output core_rsp_t main_rsp_o,
    input  core_req_t chk_req_i,
    output core_rsp_t chk_rsp_o,
    input  ctrl_in_t  ctrl_main_i,
    input  ctrl_in_t  ctrl_chk_i,
    output ctrl_out_t ctrl_main_o,
    output ctrl_out_t ctrl_chk_o,

    // configuration
    input  pair_cfg_t cfg_i,
    input  logic      fence_clear_i,
    input  fw_table_t fw_i,
    input  inj_cfg_t  inj_i,
    output logic      inj_done_o,

    // store buffer
    output logic       sb_head_valid_o,
    output sb_head_t   sb_head_o,
    output logic       sb_perm_o,
    output logic       sb_wr_valid_o,
    output sb_wr_t     sb_wr_o,
    input  logic       sb_wr_ready_i,
    input  line_addr_t sb_wr_line_i,
    input  epoch_t     sb_wr_epoch_i,
    input  logic       sb_wr_ready_next_i,
    input  line_addr_t sb_wr_line_next_i,
    input  epoch_t     sb_wr_epoch_next_i,
    input  logic    refuse_i,
    input  refuse_e refuse_reason_i,
    output logic    flush_o,
    input  logic    gather_valid_i,
    input  epoch_t  gather_epoch_i,

    // cacheable reads through fwd
    output logic    rd_req_valid_o,
    output rd_req_t rd_req_o,
    input  logic    rd_req_ready_i,
    input  logic    rd_rsp_valid_i,
    input  rd_rsp_t rd_rsp_i,
    output logic    rd_rsp_ready_o,

    // device accesses and atomics
    input  line_cnt_t  undrained_i,
    output logic       dwr_valid_o,
    output mwr_req_t   dwr_o,
    input  logic       dwr_ready_i,
    input  logic       dwr_rsp_valid_i,
    input  mwr_rsp_t   dwr_rsp_i,
    output logic       ird_valid_o,
    output mrd_req_t   ird_o,
    input  logic       ird_ready_i,
    input  logic       ird_rsp_valid_i,
    input  mrd_rsp_t   ird_rsp_i,
    input  logic       ird_rsp_deny_i,
    input  logic       commit_defer_i,
    output logic       lock_req_o,
    output line_addr_t lock_line_o,
    output logic       lock_release_o,
    input  logic       lock_held_i,
    output logic       res_set_o,
    output line_addr_t res_line_o,
    output logic       res_clear_o,
    input  logic       res_valid_i,
    input  line_addr_t res_line_i,

    // interrupt delivery
    input logic    irq_valid_i,
    input irq_id_t irq_id_i,
    input count_t  irq_count_i,
    input logic    irq_close_i,
    input logic    front_hold_i,
    output logic   read_behind_o,

    // quota closes
    input logic wm_close_i,
    input logic reclaim_close_i,

    // checkpoint store
    input  logic       ckpt_ready_main_i,
    input  logic       ckpt_ready_chk_i,
    input  logic       ckpt_free_main_i,
    input  logic       ckpt_free_chk_i,
    input  logic       ckpt_done_i,
    output logic       restore_start_o,
    output logic       restore_next_o,
    input  logic       restore_valid_main_i,
    input  ckpt_word_t restore_data_main_i,
    input  logic       restore_valid_chk_i,
    input  ckpt_word_t restore_data_chk_i,
    input  logic       restore_done_i,
    input  logic       restore_err_i,

    // errors from outside the pair
    input logic uncorr_i,
    input logic fatal_i,

    // outcome and state
    output logic              commit_o,
    output epoch_t            commit_epoch_o,
    output logic              discard_o,
    output logic              active_o,
    output logic              halt_o,
    output logic              fenced_o,
    output logic              restoring_o,
    output logic        [1:0] retries_o,
    output epoch_t            epoch_o,
    output epoch_view_t       view_o,
    output logic              restart_next_o,

    // error events
    output err_evt_t main_err_o,
    output err_evt_t chk_err_o,
    output err_evt_t mismatch_o,
    output err_evt_t cmp_ecc_o,
    output err_evt_t epoch_err_o,
    output err_evt_t epoch_mismatch_o,
    output err_evt_t io_err_o
);

  // epoch state
  count_t limit_main;
  count_t limit_chk;
  logic close_req;
  logic restart;
  logic halt_next;
  logic retire_ok_main_next;
  logic retire_ok_chk_next;
  logic retire_any_main_next;
  logic retire_any_chk_next;
  logic issued_chk_next;
  epoch_t epoch_main;
  epoch_t epoch_chk;
  logic retire_ok_main;
  logic retire_ok_chk;
  logic retire_any_main;
  logic retire_any_chk;
  logic main_idle;
  logic chk_idle;
  logic main_behind;
  logic chk_behind;
  logic close_front;
  logic close_margin;
  logic front_clear;
  logic front_clear_next;
  logic store_close;
  cmp_status_t cmp_status;

  // i/o unit
  logic io_req_valid;
  io_req_t io_req;
  logic io_req_ready;
  logic io_rsp_valid;
  io_rsp_t io_rsp;
  logic io_rsp_ready;
  logic io_close_front;
  logic io_close_after;
  count_t io_close_after_count;
  logic io_commit_defer;
  logic io_fatal;
  logic io_inj_done;
  logic cmp_inj_done;
  logic cap_rd_valid;
  rd_req_t cap_rd;
  logic cap_rd_ready;
  logic cap_rsp_valid;
  logic cap_rsp_ready;
  logic amo_rd_valid;
  rd_req_t amo_rd;
  logic amo_rsp_take;
  logic io_rd_hold;
  logic cap_head_valid;
  sb_head_t cap_head;
  logic cap_perm;
  logic cap_wait;
  logic cap_wr_valid;
  sb_wr_t cap_wr;
  logic amo_wr_valid;
  sb_wr_t amo_wr;
  logic amo_wr_ready;
  logic amo_wr_head;

  // main core towards compare
  logic main_wr_valid;
  cmp_wr_t main_wr;
  logic main_wr_ready;
  logic main_wr_room;
  logic main_wr_room_next;
  logic atom_room_next;
  logic [SkewCntW-1:0] skew_count;
  logic [SkewCntW-1:0] skew_total;
  logic io_dw_ready_next;
  logic io_head_ready_next;
  logic io_head_write_next;
  logic io_atom_ready_next;
  logic main_rd_valid;
  cmp_rd_t main_rd;
  logic main_rd_ready;
  logic repl_r_valid;
  repl_r_t repl_r;
  logic repl_b_valid;
  repl_b_t repl_b;
  logic main_blocked;

  // checker core towards compare
  logic chk_wr_valid;
  logic chk_wr_wait;
  logic main_wr_wait;
  cmp_wr_t chk_wr;
  logic chk_wr_ready;
  logic chk_rd_valid;
  cmp_rd_t chk_rd;
  logic chk_rd_ready;
  logic chk_r_valid;
  core_r_t chk_r;
  logic chk_r_ready;
  logic chk_b_valid;
  core_b_t chk_b;
  logic chk_b_ready;

  // the cores are in reset when fence_clear is written, so the answers that the capture units still
  // owe them are dropped with their trackers
  logic pair_clear;

  assign pair_clear = fence_clear_i && fenced_o;

  // main core
  // verilator lint_off PINCONNECTEMPTY
  // checker responses only reach the checker core
  eb_capture #(
      .Pair   (Pair),
      .Checker(1'b0)
  ) u_capture_main (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .early_rst_ni      (early_rst_ni),
      .fence_clear_next_i(fence_clear_next_i),
      .axi_req_i         (main_req_i),
      .axi_rsp_o         (main_rsp_o),
      .fw_i              (fw_i),
      .domain_i          (cfg_i.domain),
      .epoch_i           (epoch_main),
      .retire_ok_i       (retire_ok_main),
      .retire_any_i      (retire_any_main),
      .retire_ok_next_i  (retire_ok_main_next),
      .retire_any_next_i (retire_any_main_next),
      .issued_next_i     (1'b0),
      .halt_next_i       (halt_next),
      .halt_i            (halt_o),
      .discard_i         (discard_o),
      .fence_clear_i     (pair_clear),
      .front_clear_i     (front_clear),
      .front_clear_next_i(front_clear_next),
      .store_close_i     (store_close),
      .idle_o            (main_idle),
      .read_behind_o     (main_behind),
      .close_front_o     (close_front),
      .close_margin_o    (close_margin),
      .sb_head_valid_o   (cap_head_valid),
      .sb_head_o         (cap_head),
      .sb_perm_o         (cap_perm),
      .sb_wait_o         (cap_wait),
      .sb_wr_valid_o     (cap_wr_valid),
      .sb_wr_o           (cap_wr),
      .sb_wr_ready_i     (sb_wr_ready_i),
      .sb_wr_line_i      (sb_wr_line_i),
      .sb_wr_epoch_i     (sb_wr_epoch_i),
      .sb_wr_ready_next_i(sb_wr_ready_next_i),
      .cmp_wr_valid_o    (main_wr_valid),
      .cmp_wr_o          (main_wr),
      .cmp_wr_ready_i    (main_wr_ready),
      .cmp_wr_wait_o     (main_wr_wait),
      .cmp_room_i        (main_wr_room),
      .cmp_room_next_i   (main_wr_room_next),
      .cmp_atom_room_next_i(atom_room_next),
      .cmp_skew_count_i  ('0),
      .cmp_skew_total_i  ('0),
      .cmp_rd_valid_o    (main_rd_valid),
      .cmp_rd_o          (main_rd),
      .cmp_rd_ready_i    (main_rd_ready),
      .repl_r_valid_o    (repl_r_valid),
      .repl_r_o          (repl_r),
      .repl_b_valid_o    (repl_b_valid),
      .repl_b_o          (repl_b),
      .chk_r_valid_i     (1'b0),
      .chk_r_i           ('0),
      .chk_r_ready_o     (),
      .chk_b_valid_i     (1'b0),
      .chk_b_i           ('0),
      .chk_b_ready_o     (),
      .fwd_req_valid_o   (cap_rd_valid),
      .fwd_req_o         (cap_rd),
      .fwd_req_ready_i   (cap_rd_ready),
      .fwd_rsp_valid_i   (cap_rsp_valid),
      .fwd_rsp_i         (rd_rsp_i),
      .fwd_rsp_ready_o   (cap_rsp_ready),
      .io_req_valid_o    (io_req_valid),
      .io_req_o          (io_req),
      .io_req_ready_i    (io_req_ready),
      .io_dw_ready_next_i(io_dw_ready_next),
      .io_atom_ready_next_i(io_atom_ready_next),
      .io_rsp_valid_i    (io_rsp_valid),
      .io_rsp_i          (io_rsp),
      .io_rsp_ready_o    (io_rsp_ready),
      .err_o             (main_err_o)
  );
  // verilator lint_on PINCONNECTEMPTY

  // checker core, everything goes to compare
  // verilator lint_off PINCONNECTEMPTY
  // the checker has no store buffer, read, device or replication path, and requests no close
  eb_capture #(
      .Pair   (Pair),
      .Checker(1'b1)
  ) u_capture_chk (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .early_rst_ni      (early_rst_ni),
      .fence_clear_next_i(fence_clear_next_i),
      .axi_req_i         (chk_req_i),
      .axi_rsp_o         (chk_rsp_o),
      .fw_i              (fw_i),
      .domain_i          (cfg_i.domain),
      .epoch_i           (epoch_chk),
      .retire_ok_i       (retire_ok_chk),
      .retire_any_i      (retire_any_chk),
      .retire_ok_next_i  (retire_ok_chk_next),
      .retire_any_next_i (retire_any_chk_next),
      .issued_next_i     (issued_chk_next),
      .halt_next_i       (halt_next),
      .halt_i            (halt_o),
      .discard_i         (discard_o),
      .fence_clear_i     (pair_clear),
      .front_clear_i     (1'b1),
      .front_clear_next_i(1'b1),
      .store_close_i     (1'b0),
      .idle_o            (chk_idle),
      .read_behind_o     (chk_behind),
      .close_front_o     (),
      .close_margin_o    (),
      .sb_head_valid_o   (),
      .sb_head_o         (),
      .sb_perm_o         (),
      .sb_wait_o         (),
      .sb_wr_valid_o     (),
      .sb_wr_o           (),
      .sb_wr_ready_i     (1'b0),
      .sb_wr_line_i      ('0),
      .sb_wr_epoch_i     ('0),
      .sb_wr_ready_next_i(1'b0),
      .cmp_wr_valid_o    (chk_wr_valid),
      .cmp_wr_o          (chk_wr),
      .cmp_wr_ready_i    (chk_wr_ready),
      .cmp_wr_wait_o     (chk_wr_wait),
      .cmp_room_i        (1'b0),
      .cmp_room_next_i   (1'b0),
      .cmp_atom_room_next_i(1'b0),
      .cmp_skew_count_i  (skew_count),
      .cmp_skew_total_i  (skew_total),
      .cmp_rd_valid_o    (chk_rd_valid),
      .cmp_rd_o          (chk_rd),
      .cmp_rd_ready_i    (chk_rd_ready),
      .repl_r_valid_o    (),
      .repl_r_o          (),
      .repl_b_valid_o    (),
      .repl_b_o          (),
      .chk_r_valid_i     (chk_r_valid),
      .chk_r_i           (chk_r),
      .chk_r_ready_o     (chk_r_ready),
      .chk_b_valid_i     (chk_b_valid),
      .chk_b_i           (chk_b),
      .chk_b_ready_o     (chk_b_ready),
      .fwd_req_valid_o   (),
      .fwd_req_o         (),
      .fwd_req_ready_i   (1'b0),
      .fwd_rsp_valid_i   (1'b0),
      .fwd_rsp_i         ('0),
      .fwd_rsp_ready_o   (),
      .io_req_valid_o    (),
      .io_req_o          (),
      .io_req_ready_i    (1'b0),
      .io_dw_ready_next_i(1'b0),
      .io_atom_ready_next_i(1'b0),
      .io_rsp_valid_i    (1'b0),
      .io_rsp_i          ('0),
      .io_rsp_ready_o    (),
      .err_o             (chk_err_o)
  );
  // verilator lint_on PINCONNECTEMPTY

  // compare
  eb_compare #(
      .Pair(Pair)
  ) u_compare (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .main_wr_valid_i  (main_wr_valid),
      .main_wr_i        (main_wr),
      .main_wr_ready_o  (main_wr_ready),
      .main_wr_room_o   (main_wr_room),
      .main_wr_room_next_o(main_wr_room_next),
      .atom_room_next_o (atom_room_next),
      .main_rd_valid_i  (main_rd_valid),
      .main_rd_i        (main_rd),
      .main_rd_ready_o  (main_rd_ready),
      .main_blocked_i   (main_blocked),
      .repl_r_valid_i   (repl_r_valid),
      .repl_r_i         (repl_r),
      .repl_b_valid_i   (repl_b_valid),
      .repl_b_i         (repl_b),
      .chk_wr_valid_i   (chk_wr_valid),
      .chk_wr_wait_i    (chk_wr_wait),
      .chk_wr_i         (chk_wr),
      .chk_wr_ready_o   (chk_wr_ready),
      .skew_count_o     (skew_count),
      .skew_total_o     (skew_total),
      .chk_rd_valid_i   (chk_rd_valid),
      .chk_rd_i         (chk_rd),
      .chk_rd_ready_o   (chk_rd_ready),
      .chk_r_valid_o    (chk_r_valid),
      .chk_r_o          (chk_r),
      .chk_r_ready_i    (chk_r_ready),
      .chk_b_valid_o    (chk_b_valid),
      .chk_b_o          (chk_b),
      .chk_b_ready_i    (chk_b_ready),
      .ctrl_main_i      (ctrl_main_i),
      .ctrl_chk_i       (ctrl_chk_i),
      .ckpt_ready_main_i(ckpt_ready_main_i),
      .ckpt_ready_chk_i (ckpt_ready_chk_i),
      .epoch_main_i     (epoch_main),
      .epoch_chk_i      (epoch_chk),
      .stall_timeout_i  (cfg_i.stall_timeout),
      .halt_i           (halt_o),
      .discard_i        (discard_o),
      .inj_i            (inj_i),
      .inj_done_o       (cmp_inj_done),
      .status_o         (cmp_status),
      .mismatch_o       (mismatch_o),
      .ecc_o            (cmp_ecc_o)
  );

  // epochs, commit and rollback
  eb_epoch #(
      .Pair(Pair)
  ) u_epoch (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .ctrl_main_i           (ctrl_main_i),
      .ctrl_chk_i            (ctrl_chk_i),
      .limit_main_o          (limit_main),
      .limit_chk_o           (limit_chk),
      .close_req_o           (close_req),
      .halt_o                (halt_o),
      .restart_o             (restart),
      .restart_next_o        (restart_next_o),
      .restore_next_o        (restore_next_o),
      .epoch_main_o          (epoch_main),
      .epoch_chk_o           (epoch_chk),
      .retire_ok_main_o      (retire_ok_main),
      .retire_ok_chk_o       (retire_ok_chk),
      .retire_any_main_o     (retire_any_main),
      .retire_any_chk_o      (retire_any_chk),
      .halt_next_o           (halt_next),
      .retire_ok_main_next_o (retire_ok_main_next),
      .retire_ok_chk_next_o  (retire_ok_chk_next),
      .retire_any_main_next_o(retire_any_main_next),
      .retire_any_chk_next_o (retire_any_chk_next),
      .issued_chk_next_o     (issued_chk_next),
      .main_idle_i           (main_idle),
      .chk_idle_i            (chk_idle),
      .cfg_i                 (cfg_i),
      .enable_next_i         (enable_next_i),
      .fence_clear_i         (fence_clear_i),
      .refuse_i              (refuse_i),
      .refuse_reason_i       (refuse_reason_i),
      .close_front_i         (close_front || io_close_front),
      .close_after_i         (io_close_after),
      .after_count_i         (io_close_after_count),
      .close_margin_i        (close_margin),
      .wm_close_i            (wm_close_i),
      .reclaim_close_i       (reclaim_close_i),
      .irq_close_i           (irq_close_i),
      .cmp_i                 (cmp_status),
      .mismatch_i            (mismatch_o),
      .gather_valid_i        (gather_valid_i),
      .gather_epoch_i        (gather_epoch_i),
      .flush_o               (flush_o),
      .ckpt_done_i           (ckpt_done_i),
      .ckpt_free_main_i      (ckpt_free_main_i),
      .ckpt_free_chk_i       (ckpt_free_chk_i),
      .commit_defer_i        (commit_defer_i || io_commit_defer),
      .front_hold_i          (front_hold_i),
      .uncorr_i              (uncorr_i),
      .fatal_i               (fatal_i || io_fatal),
      .commit_o              (commit_o),
      .commit_epoch_o        (commit_epoch_o),
      .discard_o             (discard_o),
      .restore_start_o       (restore_start_o),
      .restore_done_i        (restore_done_i),
      .restore_err_i         (restore_err_i),
      .active_o              (active_o),
      .fenced_o              (fenced_o),
      .restoring_o           (restoring_o),
      .retries_o             (retries_o),
      .front_clear_o         (front_clear),
      .front_clear_next_o    (front_clear_next),
      .view_o                (view_o),
      .err_o                 (epoch_err_o),
      .mismatch_o            (epoch_mismatch_o)
  );

  assign epoch_o = epoch_main;
  assign read_behind_o = main_behind || chk_behind;

  // device accesses, atomics and the i/o log
  eb_io #(
      .Pair(Pair)
  ) u_io (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .io_req_valid_i (io_req_valid),
      .io_req_i       (io_req),
      .io_req_ready_o (io_req_ready),
      .dw_ready_next_o(io_dw_ready_next),
      .head_ready_next_o(io_head_ready_next),
      .head_write_next_o(io_head_write_next),
      .io_rsp_valid_o (io_rsp_valid),
      .io_rsp_o       (io_rsp),
      .io_rsp_ready_i (io_rsp_ready),
      .retired_i      (ctrl_main_i.retired),
      .epoch_i        (epoch_main),
      .cmp_i          (cmp_status),
      .view_i         (view_o),
      .halt_i         (halt_o),
      .discard_i      (discard_o),
      .fenced_i       (fenced_o),
      .undrained_i    (undrained_i),
      .store_close_o  (store_close),
      .close_front_o  (io_close_front),
      .commit_defer_o (io_commit_defer),
      .store_i        (sb_wr_valid_o),
      .store_epoch_i  (sb_wr_o.epoch),
      .dwr_valid_o    (dwr_valid_o),
      .dwr_o          (dwr_o),
      .dwr_ready_i    (dwr_ready_i),
      .dwr_rsp_valid_i(dwr_rsp_valid_i),
      .dwr_rsp_i      (dwr_rsp_i),
      .ird_valid_o    (ird_valid_o),
      .ird_o          (ird_o),
      .ird_ready_i    (ird_ready_i),
      .ird_rsp_valid_i(ird_rsp_valid_i),
      .ird_rsp_i      (ird_rsp_i),
      .ird_rsp_deny_i (ird_rsp_deny_i),
      .amo_rd_valid_o (amo_rd_valid),
      .amo_rd_o       (amo_rd),
      .amo_rd_ready_i (rd_req_ready_i),
      .cap_rd_fire_i  (cap_rd_valid && cap_rd_ready),
      .rd_rsp_valid_i (rd_rsp_valid_i),
      .rd_rsp_i       (rd_rsp_i),
      .cap_rsp_ready_i(cap_rsp_ready),
      .amo_rsp_take_o (amo_rsp_take),
      .cap_rd_hold_o  (io_rd_hold),
      .amo_wr_valid_o (amo_wr_valid),
      .amo_wr_o       (amo_wr),
      .amo_wr_ready_i (amo_wr_ready),
      .amo_wr_head_o  (amo_wr_head),
      .lock_req_o     (lock_req_o),
      .lock_line_o    (lock_line_o),
      .lock_release_o (lock_release_o),
      .lock_held_i    (lock_held_i),
      .res_set_o      (res_set_o),
      .res_line_o     (res_line_o),
      .res_clear_o    (res_clear_o),
      .res_valid_i    (res_valid_i),
      .res_line_i     (res_line_i),
      .close_after_o  (io_close_after),
      .after_count_o  (io_close_after_count),
      .inj_i          (inj_i),
      .inj_done_o     (io_inj_done),
      .err_o          (io_err_o),
      .fatal_o        (io_fatal)
  );

  assign inj_done_o = cmp_inj_done || io_inj_done;

  // the i/o unit's reads share the pair's path to fwd, and fwd answers a pair in request order
  assign rd_req_valid_o = amo_rd_valid || (cap_rd_valid && !io_rd_hold);
  assign rd_req_o = amo_rd_valid ? amo_rd : cap_rd;
  assign cap_rd_ready = rd_req_ready_i && !amo_rd_valid && !io_rd_hold;
  assign cap_rsp_valid = rd_rsp_valid_i && !amo_rsp_take;
  assign rd_rsp_ready_o = amo_rsp_take || cap_rsp_ready;

  // An atomic's write uses the port like a core write: a head request until the gather register
  // holds its line, then the beat. It never meets a capture write, because atomics serialize
  // the pair.
  assign amo_wr_ready = sb_wr_ready_i && (amo_wr.addr[AddrW-1:LineOffW] == sb_wr_line_i) &&
                        (amo_wr.epoch == sb_wr_epoch_i);

  // the i/o unit can take an atomic's beat in the next cycle, its write included
  assign io_atom_ready_next = io_head_ready_next ||
                              (io_head_write_next && sb_wr_ready_next_i &&
                               (amo_wr.addr[AddrW-1:LineOffW] == sb_wr_line_next_i) &&
                               (amo_wr.epoch == sb_wr_epoch_next_i));
  assign sb_head_valid_o = cap_head_valid || (amo_wr_valid && !amo_wr_ready);
  assign sb_head_o = cap_head_valid ? cap_head : '{addr: amo_wr.addr, epoch: amo_wr.epoch};
  assign sb_perm_o = cap_perm || amo_wr_head;
  assign sb_wr_valid_o = cap_wr_valid || (amo_wr_valid && amo_wr_ready);
  assign sb_wr_o = cap_wr_valid ? cap_wr : amo_wr;

  // main request waiting for a line, for fwd, for the i/o unit or at the limit
  assign main_blocked = cap_wait || (cap_rd_valid && !cap_rd_ready) ||
                        (io_req_valid && !io_req_ready) || main_wr_wait;

  // control ports of both cores
  always_comb begin
    ctrl_main_o = '0;
    ctrl_main_o.limit = limit_main;
    ctrl_main_o.close_req = close_req;
    ctrl_main_o.ckpt_ready = ckpt_ready_main_i;
    ctrl_main_o.restore_valid = restore_valid_main_i;
    ctrl_main_o.restore_data = restore_data_main_i;
    ctrl_main_o.halt = halt_o;
    ctrl_main_o.restart = restart;
    ctrl_main_o.irq_valid = irq_valid_i;
    ctrl_main_o.irq_id = irq_id_i;
    ctrl_main_o.irq_count = irq_count_i;

    ctrl_chk_o = ctrl_main_o;
    ctrl_chk_o.limit = limit_chk;
    ctrl_chk_o.ckpt_ready = ckpt_ready_chk_i;
    ctrl_chk_o.restore_valid = restore_valid_chk_i;
    ctrl_chk_o.restore_data = restore_data_chk_i;
  end

  `EB_ASSERT(IoWriteAlone_A, !(amo_wr_valid && (cap_head_valid || cap_wr_valid || cap_wait)))
  `EB_ASSERT(WriteOneAcceptance_A, cap_wr_valid |-> (main_wr_valid && main_wr_ready))
  `EB_ASSERT(AtomicWriteAllowed_A, amo_wr_valid |-> amo_wr_head)
  `EB_ASSERT(MainWriteRetireOk_A,
             main_req_i.w_valid && main_rsp_o.w_ready && !halt_o |-> retire_ok_main)
  // a checker write also retires while its limit stands and the main copy is held
  `EB_ASSERT(ChkWriteRetireOk_A,
             chk_req_i.w_valid && chk_rsp_o.w_ready && !halt_o |->
             retire_ok_chk || ($past(issued_chk_next && !halt_next) && (skew_count != '0)))
  `EB_ASSERT(NoRetireWhileHalted_A, halt_o |-> !retire_ok_main && !retire_ok_chk)
  `EB_ASSERT(RestoreBothCores_A, restore_valid_main_i == restore_valid_chk_i)
  `EB_ASSERT(NoWriteWhileHalted_A, halt_o |-> !sb_wr_valid_o)

endmodule
