module eb_sbuf_miter
  import eb_pkg::*;
  import eb_sbuf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        [NumPairs-1:0]      head_valid_i,
    input sb_head_t    [NumPairs-1:0]      head_i,
    input logic        [NumPairs-1:0]      perm_i,
    input logic        [NumPairs-1:0]      wr_valid_i,
    input sb_wr_t      [NumPairs-1:0]      wr_i,
    input logic        [NumPairs-1:0]      flush_i,
    input logic        [NumPairs-1:0]      commit_i,
    input epoch_t      [NumPairs-1:0]      commit_epoch_i,
    input logic        [NumPairs-1:0]      discard_i,
    input logic        [NumPairs-1:0]      active_i,
    input logic        [NumPairs-1:0][2:0] may_alloc_i,
    input logic        [NumPairs-1:0][2:0] may_borrow_i,
    input logic                            fwd_lk_valid_i,
    input fwd_lookup_t                     fwd_lk_i,
    input logic                            fwd_unpin_valid_i,
    input trk_t                            fwd_unpin_i,
    input logic                            drain_pick_valid_i,
    input pair_t                           drain_pick_i,
    input logic                            drain_line_ready_i,
    input logic                            drain_free_valid_i,
    input line_idx_t                       drain_free_i,
    input logic        [NumPairs-1:0]      lock_req_i,
    input line_addr_t  [NumPairs-1:0]      lock_line_i,
    input logic        [NumPairs-1:0]      lock_release_i,
    input logic        [NumPairs-1:0]      res_set_i,
    input line_addr_t  [NumPairs-1:0]      res_line_i,
    input logic        [NumPairs-1:0]      res_clear_i,
    input inj_cfg_t                        inj_i
);

  typedef struct packed {
    logic [NumPairs-1:0]        wr_ready;
    line_addr_t [NumPairs-1:0]  wr_line;
    epoch_t [NumPairs-1:0]      wr_epoch;
    logic [NumPairs-1:0]        wr_ready_next;
    line_addr_t [NumPairs-1:0]  wr_line_next;
    epoch_t [NumPairs-1:0]      wr_epoch_next;
    logic [NumPairs-1:0]        refuse;
    refuse_e [NumPairs-1:0]     refuse_reason;
    logic [NumPairs-1:0]        gather_valid;
    epoch_t [NumPairs-1:0]      gather_epoch;
    alloc_evt_t                 alloc;
    free_evt_t                  free;
    logic                       fwd_lk_ready;
    logic                       fwd_ov_valid;
    fwd_overlay_t               fwd_ov;
    logic [NumPairs-1:0]        drain_avail;
    drain_cand_t [NumPairs-1:0] drain_cand;
    logic                       drain_pick_ready;
    logic                       drain_line_valid;
    line_cnt_t [NumPairs-1:0]   undrained;
    logic [NumPairs-1:0]        lock_held;
    logic [NumPairs-1:0]        res_valid;
    line_addr_t [NumPairs-1:0]  res_line;
    logic [NumPairs-1:0]        lock_defer;
    logic                       inj_done;
    err_evt_t                   ecc;
    logic [NumPairs-1:0]        ecc_uncorr;
    logic [NumPairs-1:0]        ecc_fatal;
  } sbuf_out_t;

  sbuf_out_t   design_out;
  sbuf_out_t   mutant_out;
  drain_line_t design_line;
  drain_line_t mutant_line;

  eb_sbuf u_design (
      .*,
      .wr_ready_o(design_out.wr_ready),
      .wr_line_o(design_out.wr_line),
      .wr_epoch_o(design_out.wr_epoch),
      .wr_ready_next_o(design_out.wr_ready_next),
      .wr_line_next_o(design_out.wr_line_next),
      .wr_epoch_next_o(design_out.wr_epoch_next),
      .refuse_o(design_out.refuse),
      .refuse_reason_o(design_out.refuse_reason),
      .gather_valid_o(design_out.gather_valid),
      .gather_epoch_o(design_out.gather_epoch),
      .alloc_o(design_out.alloc),
      .free_o(design_out.free),
      .fwd_lk_ready_o(design_out.fwd_lk_ready),
      .fwd_ov_valid_o(design_out.fwd_ov_valid),
      .fwd_ov_o(design_out.fwd_ov),
      .drain_avail_o(design_out.drain_avail),
      .drain_cand_o(design_out.drain_cand),
      .drain_pick_ready_o(design_out.drain_pick_ready),
      .drain_line_valid_o(design_out.drain_line_valid),
      .undrained_o(design_out.undrained),
      .lock_held_o(design_out.lock_held),
      .res_valid_o(design_out.res_valid),
      .res_line_o(design_out.res_line),
      .lock_defer_o(design_out.lock_defer),
      .inj_done_o(design_out.inj_done),
      .ecc_o(design_out.ecc),
      .ecc_uncorr_o(design_out.ecc_uncorr),
      .ecc_fatal_o(design_out.ecc_fatal),
      .drain_line_o(design_line)
  );

  eb_sbuf_mutant u_mutant (
      .*,
      .wr_ready_o(mutant_out.wr_ready),
      .wr_line_o(mutant_out.wr_line),
      .wr_epoch_o(mutant_out.wr_epoch),
      .wr_ready_next_o(mutant_out.wr_ready_next),
      .wr_line_next_o(mutant_out.wr_line_next),
      .wr_epoch_next_o(mutant_out.wr_epoch_next),
      .refuse_o(mutant_out.refuse),
      .refuse_reason_o(mutant_out.refuse_reason),
      .gather_valid_o(mutant_out.gather_valid),
      .gather_epoch_o(mutant_out.gather_epoch),
      .alloc_o(mutant_out.alloc),
      .free_o(mutant_out.free),
      .fwd_lk_ready_o(mutant_out.fwd_lk_ready),
      .fwd_ov_valid_o(mutant_out.fwd_ov_valid),
      .fwd_ov_o(mutant_out.fwd_ov),
      .drain_avail_o(mutant_out.drain_avail),
      .drain_cand_o(mutant_out.drain_cand),
      .drain_pick_ready_o(mutant_out.drain_pick_ready),
      .drain_line_valid_o(mutant_out.drain_line_valid),
      .undrained_o(mutant_out.undrained),
      .lock_held_o(mutant_out.lock_held),
      .res_valid_o(mutant_out.res_valid),
      .res_line_o(mutant_out.res_line),
      .lock_defer_o(mutant_out.lock_defer),
      .inj_done_o(mutant_out.inj_done),
      .ecc_o(mutant_out.ecc),
      .ecc_uncorr_o(mutant_out.ecc_uncorr),
      .ecc_fatal_o(mutant_out.ecc_fatal),
      .drain_line_o(mutant_line)
  );

  logic state_equal;

  // both copies start in reset, with the same contents in registers without a reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (state_equal);
    end
  end

  // the drain line is only defined while its valid flag is high
  outputs_match :
  assert property (@(posedge clk_i) design_out == mutant_out);
  line_match :
  assert property (@(posedge clk_i) !design_out.drain_line_valid || (design_line == mutant_line));

  // The copies hold the same state, except output queue entries at or above the count. The
  // list is the register set of the formal build with two pairs.
  `define EB_SAME(name) (u_design.name == u_mutant.name)

  assign state_equal =
      `EB_SAME(active_q)
      &&
      `EB_SAME(alloc_last_pair_q)
      &&
      `EB_SAME(alloc_last_q)
      &&
      `EB_SAME(commit_batch_q)
      &&
      `EB_SAME(commit_epoch_q)
      &&
      `EB_SAME(commit_q)
      &&
      `EB_SAME(disc_cnt_q)
      &&
      `EB_SAME(discard_q)
      &&
      `EB_SAME(drain_free_q)
      &&
      `EB_SAME(drain_free_valid_q)
      &&
      `EB_SAME(drain_rd_ent_q)
      &&
      `EB_SAME(drain_rd_q)
      &&
      `EB_SAME(g_bank[0].u_bank.class_ptr_q)
      &&
      `EB_SAME(g_bank[0].u_bank.op_q)
      &&
      `EB_SAME(g_bank[0].u_bank.pair_ptr_q)
      &&
      `EB_SAME(g_bank[0].u_bank.u_ram.g_flops.mem_q)
      &&
      `EB_SAME(g_bank[0].u_bank.u_ram.g_flops.rdata_q)
      &&
      `EB_SAME(g_bank[0].u_bank.wb_q)
      &&
      `EB_SAME(g_bank[1].u_bank.class_ptr_q)
      &&
      `EB_SAME(g_bank[1].u_bank.op_q)
      &&
      `EB_SAME(g_bank[1].u_bank.pair_ptr_q)
      &&
      `EB_SAME(g_bank[1].u_bank.u_ram.g_flops.mem_q)
      &&
      `EB_SAME(g_bank[1].u_bank.u_ram.g_flops.rdata_q)
      &&
      `EB_SAME(g_bank[1].u_bank.wb_q)
      &&
      `EB_SAME(g_bank[2].u_bank.class_ptr_q)
      &&
      `EB_SAME(g_bank[2].u_bank.op_q)
      &&
      `EB_SAME(g_bank[2].u_bank.pair_ptr_q)
      &&
      `EB_SAME(g_bank[2].u_bank.u_ram.g_flops.mem_q)
      &&
      `EB_SAME(g_bank[2].u_bank.u_ram.g_flops.rdata_q)
      &&
      `EB_SAME(g_bank[2].u_bank.wb_q)
      &&
      `EB_SAME(g_bank[3].u_bank.class_ptr_q)
      &&
      `EB_SAME(g_bank[3].u_bank.op_q)
      &&
      `EB_SAME(g_bank[3].u_bank.pair_ptr_q)
      &&
      `EB_SAME(g_bank[3].u_bank.u_ram.g_flops.mem_q)
      &&
      `EB_SAME(g_bank[3].u_bank.u_ram.g_flops.rdata_q)
      &&
      `EB_SAME(g_bank[3].u_bank.wb_q)
      &&
      `EB_SAME(g_gather[0].u_gather.beat_cnt_q)
      &&
      `EB_SAME(g_gather[0].u_gather.beat_q)
      &&
      `EB_SAME(g_gather[0].u_gather.beat_valid_q)
      &&
      `EB_SAME(g_gather[0].u_gather.count_q)
      &&
      `EB_SAME(g_gather[0].u_gather.flush_cnt_q)
      &&
      `EB_SAME(g_gather[0].u_gather.flush_pend_q)
      &&
      `EB_SAME(g_gather[0].u_gather.gather_q)
      &&
      `EB_SAME(g_gather[0].u_gather.port_epoch_q)
      &&
      `EB_SAME(g_gather[0].u_gather.port_line_q)
      &&
      `EB_SAME(g_gather[0].u_gather.port_valid_q)
      &&
      `EB_SAME(g_gather[0].u_gather.queue_q)
      &&
      `EB_SAME(g_gather[1].u_gather.beat_cnt_q)
      &&
      `EB_SAME(g_gather[1].u_gather.beat_q)
      &&
      `EB_SAME(g_gather[1].u_gather.beat_valid_q)
      &&
      `EB_SAME(g_gather[1].u_gather.count_q)
      &&
      `EB_SAME(g_gather[1].u_gather.flush_cnt_q)
      &&
      `EB_SAME(g_gather[1].u_gather.flush_pend_q)
      &&
      `EB_SAME(g_gather[1].u_gather.gather_q)
      &&
      `EB_SAME(g_gather[1].u_gather.port_epoch_q)
      &&
      `EB_SAME(g_gather[1].u_gather.port_line_q)
      &&
      `EB_SAME(g_gather[1].u_gather.port_valid_q)
      &&
      `EB_SAME(g_gather[1].u_gather.queue_q)
      &&
      `EB_SAME(head_q)
      &&
      `EB_SAME(may_alloc_q)
      &&
      `EB_SAME(may_borrow_q)
      &&
      `EB_SAME(out_cnt_q)
      &&
      `EB_SAME(pick_cnt_q)
      &&
      `EB_SAME(pick_q)
      &&
      `EB_SAME(pin_q)
      &&
      `EB_SAME(set_full_q)
      &&
      `EB_SAME(u_atom.alloc_late_q)
      &&
      `EB_SAME(u_atom.alloc_q)
      &&
      `EB_SAME(u_atom.defer_q)
      &&
      `EB_SAME(u_atom.held_q)
      &&
      `EB_SAME(u_atom.line_q)
      &&
      `EB_SAME(u_atom.ptr_q)
      &&
      `EB_SAME(u_atom.read_line_q)
      &&
      `EB_SAME(u_atom.read_q)
      &&
      `EB_SAME(u_atom.read_watch_q)
      &&
      `EB_SAME(u_atom.res_line_q)
      &&
      `EB_SAME(u_atom.res_q)
      &&
      `EB_SAME(u_atom.watch_q)
      &&
      `EB_SAME(u_ecc.ecc_fatal_o)
      &&
      `EB_SAME(u_ecc.ecc_o)
      &&
      `EB_SAME(u_ecc.ecc_uncorr_o)
      &&
      `EB_SAME(u_ecc.inj_done_o)
      &&
      `EB_SAME(u_ecc.inj_taken_q)
      &&
      `EB_SAME(u_fwd.acc_q)
      &&
      `EB_SAME(u_fwd.acc_rank_q)
      &&
      `EB_SAME(u_fwd.f1_q)
      &&
      `EB_SAME(u_fwd.f2_q)
      &&
      `EB_SAME(u_fwd.fwd_ov_o)
      &&
      `EB_SAME(u_fwd.fwd_ov_valid_o)
      &&
      `EB_SAME(u_fwd.pend_q)
      &&
      `EB_SAME(u_fwd.pins_q)
      &&
      `EB_SAME(u_fwd.skid_q)
      &&
      `EB_SAME(u_fwd.tag_err_o)
      &&
      `EB_SAME(u_fwd.wait_q)
      &&
      `EB_SAME(u_lines.alloc_q)
      &&
      `EB_SAME(u_lines.lines_q)
      &&
      `EB_SAME(u_lines.links_q)
      &&
      `EB_SAME(u_lines.newest_q)
      &&
      `EB_SAME(u_lookup.active_q)
      &&
      `EB_SAME(u_lookup.alloc_late_q)
      &&
      `EB_SAME(u_lookup.alloc_late_set_q)
      &&
      `EB_SAME(u_lookup.arrive_turn_q)
      &&
      `EB_SAME(u_lookup.arrive_turn_valid_q)
      &&
      `EB_SAME(u_lookup.go_q)
      &&
      `EB_SAME(u_lookup.inflight_q)
      &&
      `EB_SAME(u_lookup.l1_q)
      &&
      `EB_SAME(u_lookup.l3_free_q)
      &&
      `EB_SAME(u_lookup.l3_q)
      &&
      `EB_SAME(u_lookup.multi_q)
      &&
      `EB_SAME(u_lookup.rr_ptr_q)
      &&
      `EB_SAME(u_lookup.streaming_q)
      &&
      `EB_SAME(u_lookup.u_held.ahead_epoch_q)
      &&
      `EB_SAME(u_lookup.u_held.ahead_fly_q)
      &&
      `EB_SAME(u_lookup.u_held.ahead_line_q)
      &&
      `EB_SAME(u_lookup.u_held.ahead_pend_q)
      &&
      `EB_SAME(u_lookup.u_held.ahead_ptr_q)
      &&
      `EB_SAME(u_lookup.u_held.hold_free_q)
      &&
      `EB_SAME(u_lookup.u_held.hold_q)
      &&
      `EB_SAME(u_lookup.u_held.take_q)
      &&
      `EB_SAME(u_lookup.u_held.turn_q)
      &&
      `EB_SAME(u_lookup.u_refuse.epoch_q)
      &&
      `EB_SAME(u_lookup.u_refuse.line_q)
      &&
      `EB_SAME(u_lookup.u_refuse.may_alloc_q)
      &&
      `EB_SAME(u_lookup.u_refuse.reason_q)
      &&
      `EB_SAME(u_lookup.u_refuse.refused_q)
      &&
      `EB_SAME(u_lookup.u_refuse.set_q)
      &&
      `EB_SAME(u_lookup.u_view.tag_err_o)
      &&
      `EB_SAME(u_lookup.u_view.view_q)
      &&
      `EB_SAME(u_lookup.u_view.way_ptr_q)
      &&
      `EB_SAME(u_order.alloc_pair_q)
      &&
      `EB_SAME(u_order.alloc_parity_q)
      &&
      `EB_SAME(u_order.alloc_q)
      &&
      `EB_SAME(u_order.batch_cnt_q)
      &&
      `EB_SAME(u_order.cq_cnt_q)
      &&
      `EB_SAME(u_order.cq_q)
      &&
      `EB_SAME(u_order.first_q)
      &&
      `EB_SAME(u_order.free_o)
      &&
      `EB_SAME(u_order.fs2_set_q)
      &&
      `EB_SAME(u_order.fs2_valid_q)
      &&
      `EB_SAME(u_order.head_q)
      &&
      `EB_SAME(u_order.last_q)
      &&
      `EB_SAME(u_order.nbatch_q)
      &&
      `EB_SAME(u_order.open_cnt_q)
      &&
      `EB_SAME(u_order.s2_q)
      &&
      `EB_SAME(u_order.s3_q)
      &&
      `EB_SAME(u_order.search_head_q)
      &&
      `EB_SAME(u_order.search_q)
      &&
      `EB_SAME(u_order.search_valid_q)
      &&
      `EB_SAME(u_order.tail_q)
      &&
      `EB_SAME(u_order.undrained_q)
      &&
      `EB_SAME(u_tags.g_port[0].err_q)
      &&
      `EB_SAME(u_tags.g_port[0].rd_q)
      &&
      `EB_SAME(u_tags.g_port[0].set_q)
      &&
      `EB_SAME(u_tags.g_port[0].wb_q)
      &&
      `EB_SAME(u_tags.g_port[0].written_q)
      &&
      `EB_SAME(u_tags.g_port[0].written_set_q)
      &&
      `EB_SAME(u_tags.g_port[1].err_q)
      &&
      `EB_SAME(u_tags.g_port[1].rd_q)
      &&
      `EB_SAME(u_tags.g_port[1].set_q)
      &&
      `EB_SAME(u_tags.g_port[1].wb_q)
      &&
      `EB_SAME(u_tags.g_port[1].written_q)
      &&
      `EB_SAME(u_tags.g_port[1].written_set_q)
      &&
      `EB_SAME(u_tags.g_way[0].u_fwd_ram.g_flops.mem_q)
      &&
      `EB_SAME(u_tags.g_way[0].u_fwd_ram.g_flops.rdata_q)
      &&
      `EB_SAME(u_tags.g_way[0].u_lk_ram.g_flops.mem_q)
      &&
      `EB_SAME(u_tags.g_way[0].u_lk_ram.g_flops.rdata_q)
      &&
      `EB_SAME(u_tags.g_way[1].u_fwd_ram.g_flops.mem_q)
      &&
      `EB_SAME(u_tags.g_way[1].u_fwd_ram.g_flops.rdata_q)
      &&
      `EB_SAME(u_tags.g_way[1].u_lk_ram.g_flops.mem_q)
      &&
      `EB_SAME(u_tags.g_way[1].u_lk_ram.g_flops.rdata_q)
      &&
      `EB_SAME(u_tags.g_way[2].u_fwd_ram.g_flops.mem_q)
      &&
      `EB_SAME(u_tags.g_way[2].u_fwd_ram.g_flops.rdata_q)
      &&
      `EB_SAME(u_tags.g_way[2].u_lk_ram.g_flops.mem_q)
      &&
      `EB_SAME(u_tags.g_way[2].u_lk_ram.g_flops.rdata_q)
      &&
      `EB_SAME(u_tags.g_way[3].u_fwd_ram.g_flops.mem_q)
      &&
      `EB_SAME(u_tags.g_way[3].u_fwd_ram.g_flops.rdata_q)
      &&
      `EB_SAME(u_tags.g_way[3].u_lk_ram.g_flops.mem_q)
      &&
      `EB_SAME(u_tags.g_way[3].u_lk_ram.g_flops.rdata_q)
      &&
      `EB_SAME(u_tags.wr_code_q)
      &&
      `EB_SAME(u_tags.wr_q)
      &&
      `EB_SAME(u_tags.wr_set_q)
      &&
      `EB_SAME(u_tags.wr_way_q);

  `undef EB_SAME

  logic queue_equal;

  always_comb begin
    queue_equal = 1'b1;
    for (int i = 0; i < 3; i++) begin
      if ((u_design.out_cnt_q > i) && (u_design.out_q[i] != u_mutant.out_q[i])) begin
        queue_equal = 1'b0;
      end
    end
  end

  state_match :
  assert property (@(posedge clk_i) state_equal);
  queue_match :
  assert property (@(posedge clk_i) queue_equal);

endmodule
