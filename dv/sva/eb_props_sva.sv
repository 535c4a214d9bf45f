`include "eb_assert.svh"

// commit only after equal signatures and with no unmatched main-core record of the epoch
module eb_commit_gate_sva
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input cmp_status_t cmp_i,
    input logic        commit_o,
    input epoch_t      commit_epoch_o,
    input logic        discard_o
);

  localparam int unsigned NumEpochs = 2 ** EpochW;

  // equal signatures per epoch since its commit or the last rollback, as of the previous cycle,
  // and the previous cycle's pending record
  logic [NumEpochs-1:0] equal_q;
  logic [NumEpochs-1:0] equal_prev_q;
  logic                 pend_prev_q;
  epoch_t               pend_epoch_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      equal_q           <= '0;
      equal_prev_q      <= '0;
      pend_prev_q       <= 1'b0;
      pend_epoch_prev_q <= '0;
    end else begin
      logic [NumEpochs-1:0] equal_now;
      equal_now = equal_q;
      if (cmp_i.sig_valid && cmp_i.sig_equal) equal_now[cmp_i.sig_epoch] = 1'b1;
      equal_prev_q <= equal_now;
      equal_q      <= equal_now;
      if (commit_o) equal_q[commit_epoch_o] <= 1'b0;
      if (discard_o) equal_q <= '0;
      pend_prev_q       <= cmp_i.pend_valid;
      pend_epoch_prev_q <= cmp_i.pend_epoch;
    end
  end

  CommitAfterEqual_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_o |-> equal_prev_q[commit_epoch_o])
  else $error("assertion %m failed: epoch %0d committed before its signatures compared equal",
              commit_epoch_o);

  CommitNothingPending_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_o |-> !(pend_prev_q && (pend_epoch_prev_q == commit_epoch_o)))
  else $error("assertion %m failed: epoch %0d committed with an unmatched record", commit_epoch_o);

endmodule

// a line leaves for the manager port once per allocation and only after its epoch committed; a
// committed line is not freed or reused before it left
module eb_drain_once_sva
  import eb_pkg::*;
  import eb_sbuf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        [NumPairs-1:0] commit_i,
    input epoch_t      [NumPairs-1:0] commit_epoch_i,
    input logic        [NumPairs-1:0] discard_i,
    input logic                       alloc_valid,
    input line_idx_t                  alloc_line,
    input pair_t                      alloc_pair,
    input epoch_t                     alloc_epoch,
    input logic                       drain_line_valid_o,
    input line_idx_t                  drain_line,
    input logic                       drain_line_ready_i,
    input logic                       free_valid,
    input line_idx_t                  free_line
);

  localparam int unsigned NumEpochs = 2 ** EpochW;

  typedef logic [NumLines-1:0] line_vec_t;

  // shadow state as one bit vector per state, and the open lines of each pair and epoch, so
  // that a commit or a discard moves whole vectors
  line_vec_t open_q;
  line_vec_t committed_q;
  line_vec_t sent_q;
  line_vec_t epoch_lines_q[NumPairs][NumEpochs];
  logic      line_out;

  assign line_out = drain_line_valid_o && drain_line_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q        <= '0;
      committed_q   <= '0;
      sent_q        <= '0;
      epoch_lines_q <= '{default: '{default: '0}};
    end else begin
      line_vec_t open_n;
      line_vec_t committed_n;
      line_vec_t sent_n;
      open_n      = open_q;
      committed_n = committed_q;
      sent_n      = sent_q;
      for (int p = 0; p < NumPairs; p++) begin
        if (commit_i[p]) begin
          committed_n = committed_n | (open_n & epoch_lines_q[p][commit_epoch_i[p]]);
          open_n = open_n & ~epoch_lines_q[p][commit_epoch_i[p]];
          epoch_lines_q[p][commit_epoch_i[p]] <= '0;
        end
        if (discard_i[p]) begin
          for (int e = 0; e < NumEpochs; e++) begin
            if (!(commit_i[p] && (commit_epoch_i[p] == epoch_t'(e)))) begin
              open_n = open_n & ~epoch_lines_q[p][e];
              epoch_lines_q[p][e] <= '0;
            end
          end
        end
      end
      // a line allocated in the cycle of its pair's discard is discarded with it
      if (alloc_valid && !discard_i[32'(alloc_pair)%NumPairs]) begin
        open_n[alloc_line] = 1'b1;
        epoch_lines_q[32'(alloc_pair)%NumPairs][alloc_epoch][alloc_line] <= 1'b1;
      end
      if (line_out) begin
        committed_n[drain_line] = 1'b0;
        sent_n[drain_line] = 1'b1;
      end
      if (free_valid) sent_n[free_line] = 1'b0;
      open_q      <= open_n;
      committed_q <= committed_n;
      sent_q      <= sent_n;
    end
  end

  AllocIntoFree_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid |-> !(open_q[alloc_line] || committed_q[alloc_line] || sent_q[alloc_line]))
  else $error("assertion %m failed: line %0d reused before it drained", alloc_line);

  DrainAfterCommitOnce_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_out |-> committed_q[drain_line])
  else $error("assertion %m failed: line %0d drains while open %0b, handed over %0b",
              drain_line, open_q[drain_line], sent_q[drain_line]);

  FreeAfterDrain_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid |-> sent_q[free_line])
  else $error("assertion %m failed: line %0d freed while open %0b, committed %0b", free_line,
              open_q[free_line], committed_q[free_line]);

endmodule

// every manager address issue lies in a region that allows the domain of the pair in its id; an
// address is checked when it is first offered, against the firewall of two cycles before, and an
// offered address stays until it is taken
module eb_fw_sva
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     aw_valid,
    input logic                     aw_ready,
    input addr_t                    aw_addr,
    input pair_t                    aw_pair,
    input logic                     ar_valid,
    input logic                     ar_ready,
    input addr_t                    ar_addr,
    input pair_t                    ar_pair,
    input pair_cfg_t [NumPairs-1:0] cfg_i,
    input fw_table_t                fw_i
);

  function automatic logic fw_pass(fw_table_t fw, pair_cfg_t [NumPairs-1:0] cfg,
                                   logic [AddrW-1:RegionGranW] page, pair_t pair);
    logic    found;
    logic    pass;
    domain_t domain;
    domain = '0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == pair) domain = cfg[p].domain;
    end
    found = 1'b0;
    pass  = 1'b0;
    for (int r = 0; r < NumRegions; r++) begin
      if (!found && fw[r].en && (page >= fw[r].base) && (page <= fw[r].limit)) begin
        found = 1'b1;
        pass  = fw[r].allow[domain];
      end
    end
    return pass;
  endfunction

  fw_table_t                fw_q1;
  fw_table_t                fw_q2;
  pair_cfg_t [NumPairs-1:0] cfg_q1;
  pair_cfg_t [NumPairs-1:0] cfg_q2;
  logic                     aw_wait_q;
  logic                     ar_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_wait_q <= 1'b0;
      ar_wait_q <= 1'b0;
    end else begin
      aw_wait_q <= aw_valid && !aw_ready;
      ar_wait_q <= ar_valid && !ar_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    fw_q1  <= fw_i;
    fw_q2  <= fw_q1;
    cfg_q1 <= cfg_i;
    cfg_q2 <= cfg_q1;
  end

  WriteInRegion_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid && !aw_wait_q |-> fw_pass(fw_q2, cfg_q2, aw_addr[AddrW-1:RegionGranW], aw_pair))
  else $error("assertion %m failed: write to %h outside the regions of its pair", aw_addr);

  ReadInRegion_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid && !ar_wait_q |-> fw_pass(fw_q2, cfg_q2, ar_addr[AddrW-1:RegionGranW], ar_pair))
  else $error("assertion %m failed: read of %h outside the regions of its pair", ar_addr);

endmodule

// a pair that offers a committed line or a released device write is picked within the turn
// bound of the specification, not counting the cycles it excludes; the bound does not apply
// while a pair is starved
module eb_grant_bound_sva
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     port_stall,
    input logic                     starved,
    input pair_cfg_t [NumPairs-1:0] cfg_i,
    input logic      [NumPairs-1:0] cand_valid_i,
    input logic      [NumPairs-1:0] dwr_valid_i,
    input logic                     pick_valid_o,
    input pair_t                    pick_o,
    input logic                     pick_ready_i,
    input logic                     dwr_start,
    input pair_t                    dwr_pair,
    input logic      [MgrWrites-1:0] busy_q
);

  localparam int unsigned LineBeats = BeatsPerLine;
  localparam int unsigned BufLines = 12;

  logic excluded;

  assign excluded = port_stall || (&busy_q) || (pick_valid_o && !pick_ready_i);

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    int unsigned bound;
    int unsigned wait_q;
    logic granted;

    always_comb begin
      bound = BufLines * LineBeats + 16;
      for (int q = 0; q < NumPairs; q++) begin
        if (q != p) begin
          bound += 4 * ((cfg_i[q].weight == '0) ? 1 : 32'(cfg_i[q].weight)) + LineBeats - 1;
        end
      end
    end

    assign granted = (pick_valid_o && pick_ready_i && (pick_o == pair_t'(p))) ||
        (dwr_start && (dwr_pair == pair_t'(p)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= 0;
      end else if (granted || !(cand_valid_i[p] || dwr_valid_i[p]) || starved) begin
        wait_q <= 0;
      end else if (!excluded) begin
        wait_q <= wait_q + 1;
      end
    end

    PickedWithinBound_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q <= bound)
    else $error("assertion %m failed: pair %0d waits %0d counted cycles for the manager port", p,
                wait_q);
  end

endmodule

// a starved pair is no longer starved, or no pair holds a borrowed line, within the bound of
// the specification; intervals in which the manager port breaks the bound's assumption (an AW or
// W beat held back) are not checked
module eb_resv_return_sva
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     aw_fire,
    input mgr_id_t                  aw_id,
    input logic                     w_last_fire,
    input logic                     b_fire,
    input mgr_id_t                  b_id,
    input logic                     port_stall,
    input pair_cfg_t [NumPairs-1:0] cfg_i,
    input logic      [NumPairs-1:0] starved,
    input line_cnt_t [NumPairs-1:0] borrowed
);

  // write response latency: cycles from the last W beat of a burst to its B
  mgr_id_t aw_ids[$];
  longint unsigned last_w[2**MgrIdW];
  longint unsigned cycle_q;
  longint unsigned resp_latency_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= 0;
      resp_latency_q <= 0;
      aw_ids.delete();
    end else begin
      cycle_q <= cycle_q + 1;
      if (aw_fire) aw_ids.push_back(aw_id);
      if (w_last_fire && (aw_ids.size() != 0)) begin
        last_w[aw_ids[0]] <= cycle_q;
        void'(aw_ids.pop_front());
      end
      if (b_fire && (cycle_q - last_w[b_id] > resp_latency_q)) begin
        resp_latency_q <= cycle_q - last_w[b_id];
      end
    end
  end

  // borrow limit sum and largest stall timeout of the pairs that may borrow
  longint unsigned borrow_sum;
  longint unsigned stall_max;
  logic any_borrowed;

  always_comb begin
    borrow_sum = 0;
    stall_max = 0;
    any_borrowed = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      if (cfg_i[p].borrow_en) begin
        borrow_sum += longint'(cfg_i[p].borrow_limit);
        if (longint'(cfg_i[p].stall_timeout) > stall_max) stall_max = longint'(cfg_i[p].stall_timeout);
      end
      if (borrowed[p] != '0) any_borrowed = 1'b1;
    end
  end

  longint unsigned span;

  assign span = 2 * stall_max + 4 * borrow_sum + ((borrow_sum + 31) / 32 + 3) * resp_latency_q + 512;

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    longint unsigned elapsed_q;
    logic            checked_q;
    logic            met_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        elapsed_q <= 0;
        checked_q <= 1'b0;
        met_q     <= 1'b0;
      end else if (!starved[p]) begin
        if (elapsed_q != 0) elapsed_q <= 0;
        if (!checked_q) checked_q <= 1'b1;
        if (met_q) met_q <= 1'b0;
      end else begin
        elapsed_q <= elapsed_q + 1;
        if (port_stall) checked_q <= 1'b0;
        if (!any_borrowed) met_q <= 1'b1;
      end
    end

    ReservationReturned_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        starved[p] && checked_q && !met_q && any_borrowed |-> elapsed_q <= span)
    else $error("assertion %m failed: pair %0d starved for %0d cycles, past the bound %0d", p,
                elapsed_q, span);
  end

endmodule

bind eb_epoch eb_commit_gate_sva u_commit_gate_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cmp_i         (cmp_i),
    .commit_o      (commit_o),
    .commit_epoch_o(commit_epoch_o),
    .discard_o     (discard_o)
);

bind eb_sbuf eb_drain_once_sva u_drain_once_sva (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .commit_i          (commit_i),
    .commit_epoch_i    (commit_epoch_i),
    .discard_i         (discard_i),
    .alloc_valid       (alloc_req.valid),
    .alloc_line        (line_index(alloc_req.set, alloc_req.way)),
    .alloc_pair        (alloc_req.pair),
    .alloc_epoch       (alloc_req.epoch),
    .drain_line_valid_o(drain_line_valid_o),
    .drain_line        (drain_line_o.line),
    .drain_line_ready_i(drain_line_ready_i),
    .free_valid        (free_valid),
    .free_line         (free_line)
);

bind eb_drain eb_fw_sva u_fw_sva (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .aw_valid(mgr_req_o.aw_valid),
    .aw_ready(mgr_rsp_i.aw_ready),
    .aw_addr (mgr_req_o.aw.addr),
    .aw_pair (mgr_req_o.aw.id[MgrIdW-1:MgrTrkW]),
    .ar_valid(mgr_req_o.ar_valid),
    .ar_ready(mgr_rsp_i.ar_ready),
    .ar_addr (mgr_req_o.ar.addr),
    .ar_pair (mgr_req_o.ar.id[MgrIdW-1:MgrTrkW]),
    .cfg_i   (cfg_i),
    .fw_i    (fw_i)
);

bind eb_top eb_grant_bound_sva u_grant_bound_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .port_stall  ((mgr_req_o.aw_valid && !mgr_rsp_i.aw_ready) ||
                  (mgr_req_o.w_valid && !mgr_rsp_i.w_ready)),
    .starved     (|u_quota.starved_q),
    .cfg_i       (pair_cfg),
    .cand_valid_i(drain_avail),
    .dwr_valid_i (dwr_valid),
    .pick_valid_o(drain_pick_valid),
    .pick_o      (drain_pick),
    .pick_ready_i(drain_pick_ready),
    .dwr_start   (u_drain.dwr_start),
    .dwr_pair    (u_drain.dwr_pair),
    .busy_q      (u_drain.busy_q)
);

bind eb_top eb_resv_return_sva u_resv_return_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .aw_fire    (mgr_req_o.aw_valid && mgr_rsp_i.aw_ready),
    .aw_id      (mgr_req_o.aw.id),
    .w_last_fire(mgr_req_o.w_valid && mgr_rsp_i.w_ready && mgr_req_o.w.last),
    .b_fire     (mgr_rsp_i.b_valid && mgr_req_o.b_ready),
    .b_id       (mgr_rsp_i.b.id),
    .port_stall ((mgr_req_o.aw_valid && !mgr_rsp_i.aw_ready) ||
                 (mgr_req_o.w_valid && !mgr_rsp_i.w_ready)),
    .cfg_i      (pair_cfg),
    .starved    (u_quota.starved_q),
    .borrowed   (u_quota.borrowed_q)
);
