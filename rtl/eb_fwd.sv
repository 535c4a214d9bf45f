`include "eb_assert.svh"

module eb_fwd
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // main-core reads per pair
    input  logic    [NumPairs-1:0] req_valid_i,
    input  rd_req_t [NumPairs-1:0] req_i,
    output logic    [NumPairs-1:0] req_ready_o,
    output logic    [NumPairs-1:0] rsp_valid_o,
    output rd_rsp_t [NumPairs-1:0] rsp_o,
    input  logic    [NumPairs-1:0] rsp_ready_i,

    // store buffer lookup
    output logic         lk_valid_o,
    output fwd_lookup_t  lk_o,
    input  logic         lk_ready_i,
    input  logic         ov_valid_i,
    input  fwd_overlay_t ov_i,
    output logic         unpin_valid_o,
    output trk_t         unpin_o,

    // manager reads through the drain
    output logic     [NumPairs-1:0] mrd_valid_o,
    output mrd_req_t [NumPairs-1:0] mrd_o,
    input  logic     [NumPairs-1:0] mrd_ready_i,
    input  logic                    mrd_rsp_valid_i,
    input  pair_t                   mrd_rsp_pair_i,
    input  mrd_rsp_t                mrd_rsp_i,
    input  logic                    mrd_rsp_deny_i,

    // rollback marks the pair's reads stale
    input logic [NumPairs-1:0] discard_i,

    // manager error on a read
    output err_evt_t err_o
);

  localparam int unsigned NumTrk = MgrReads;
  localparam int unsigned RecvW = BeatIdxW + 1;
  localparam int unsigned ByteEndW = LineOffW + 1;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCntW = $clog2(OutDepth + 1);
  localparam int unsigned QueueCntW = $clog2(NumTrk + 1);
  localparam int unsigned DataRamDepth = NumTrk * BeatsPerLine;
  localparam int unsigned RespW = $bits(axi_resp_e);
  localparam int unsigned DataRamW = RespW + DataW;
  localparam int unsigned OvRamW = LineBytes + LineW;
  localparam int unsigned MaxSize = $clog2(StrbW);

  typedef logic [LineOffW-1:0] line_off_t;
  typedef logic [ByteEndW-1:0] byte_end_t;
  typedef logic [RecvW-1:0] recv_t;

  // a pair number past the build reads entry 0
  function automatic pair_t in_build(pair_t pair);
    return (32'(pair) < NumPairs) ? pair : pair_t'(0);
  endfunction

  // request fields kept while a tracker is busy
  typedef struct packed {
    pair_t                      pair;
    logic                       gen;
    line_addr_t                 line;
    line_off_t                  aligned;
    logic [LineOffW-1:BeatOffW] wrap_mask;
    logic [2:0]                 size;
    beat_idx_t                  len;
    beat_idx_t                  first;
    beat_idx_t                  last;
    line_off_t                  byte_lo;
    byte_end_t                  byte_end;
  } trk_info_t;

  // tracker state
  logic        [  NumTrk-1:0] busy_q;
  logic        [  NumTrk-1:0] stale_q;
  logic        [  NumTrk-1:0] ov_done_q;
  logic        [  NumTrk-1:0] hit_q;
  logic        [  NumTrk-1:0] mrd_wait_q;
  logic        [  NumTrk-1:0] mrd_out_q;
  logic        [  NumTrk-1:0] unpin_pend_q;
  logic        [  NumTrk-1:0] unpinned_q;
  logic        [  NumTrk-1:0] out_done_q;
  recv_t       [  NumTrk-1:0] recv_q;
  trk_info_t   [  NumTrk-1:0] info_q;

  // tracker events of this cycle
  logic        [  NumTrk-1:0] trk_alloc;
  logic        [  NumTrk-1:0] trk_ov;
  logic        [  NumTrk-1:0] trk_unpin_set;
  logic        [  NumTrk-1:0] trk_unpin_emit;
  logic        [  NumTrk-1:0] trk_mrd_issue;
  logic        [  NumTrk-1:0] trk_mrd_drop;
  logic        [  NumTrk-1:0] trk_beat;
  logic        [  NumTrk-1:0] trk_last_beat;
  logic        [  NumTrk-1:0] trk_out_last;
  logic        [  NumTrk-1:0] trk_discard;
  logic        [  NumTrk-1:0] trk_free;

  // response stage selection, used by both data rams
  logic                       out_issue;
  trk_t                       out_tag;
  beat_idx_t                  out_beat;

  // acceptance and lookup
  logic                       alloc_avail;
  trk_t                       alloc_idx;
  logic        [NumPairs-1:0] req_pend;
  logic                       req_any;
  logic        [NumPairs-1:0] req_gnt;
  pair_t                      req_pair;
  logic                       lk_free;
  logic                       accept;
  // verilator lint_off UNUSEDSIGNAL
  // the epoch of a read plays no part in forwarding
  rd_req_t                    req_sel;
  // verilator lint_on UNUSEDSIGNAL
  trk_info_t                  req_info;

  logic                       lk_valid_q;
  fwd_lookup_t                lk_q;

  eb_find_first #(
      .Width(NumTrk)
  ) u_alloc_find (
      .vec_i  (~busy_q),
      .valid_o(alloc_avail),
      .idx_o  (alloc_idx)
  );

  // a pair holding trackers leaves one free for every other pair, so no pair can starve the rest
  logic [QueueCntW-1:0] idle_count;
  logic [ NumPairs-1:0] pair_holds;
  logic [ NumPairs-1:0] pair_may_take;

  eb_popcount #(
      .Width(NumTrk)
  ) u_idle_count (
      .vec_i  (~busy_q),
      .count_o(idle_count)
  );

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      pair_holds[p] = 1'b0;
      for (int t = 0; t < NumTrk; t++) begin
        pair_holds[p] |= busy_q[t] && (info_q[t].pair == pair_t'(p));
      end
      pair_may_take[p] = pair_holds[p] ? (32'(idle_count) >= NumPairs) : (idle_count != '0);
    end
  end

  assign req_pend = req_valid_i & ~discard_i & pair_may_take;

  eb_rr_arb #(
      .N(NumPairs)
  ) u_req_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_pend),
      .advance_i(accept),
      .valid_o  (req_any),
      .gnt_o    (req_gnt),
      .idx_o    (req_pair)
  );

  assign lk_free = !lk_valid_q || lk_ready_i;
  // verilator lint_off SYNCASYNCNET
  // the reset is released synchronously, so it may hold ready low in reset
  assign accept = rst_ni && req_any && alloc_avail && lk_free;
  assign req_ready_o = (rst_ni && alloc_avail && lk_free) ? req_gnt : '0;
  // verilator lint_on SYNCASYNCNET
  assign req_sel = req_i[in_build(req_pair)];

  // byte range and beat order of the request within its line
  always_comb begin
    line_off_t beat_mask;
    byte_end_t one_beat;
    byte_end_t span;
    line_off_t base;
    line_off_t wrap_mask;

    base = '0;
    one_beat = byte_end_t'(1) << req_sel.size;
    beat_mask = line_off_t'(one_beat - byte_end_t'(1));
    span = (byte_end_t'(req_sel.len[BeatIdxW-1:0]) + byte_end_t'(1)) << req_sel.size;

    req_info.pair = req_pair;
    req_info.gen = req_sel.gen;
    req_info.line = req_sel.addr[AddrW-1:LineOffW];
    req_info.aligned = req_sel.addr[LineOffW-1:0] & ~beat_mask;
    req_info.size = req_sel.size;
    req_info.len = req_sel.len[BeatIdxW-1:0];

    if (req_sel.burst == BurstWrap) begin
      wrap_mask = line_off_t'(span - byte_end_t'(1));
      base = req_info.aligned & ~wrap_mask;
      req_info.byte_lo = base;
      req_info.byte_end = byte_end_t'(base) + byte_end_t'(span);
    end else begin
      wrap_mask = '1;
      req_info.byte_lo = req_sel.addr[LineOffW-1:0];
      req_info.byte_end = byte_end_t'(req_info.aligned) + byte_end_t'(span);
    end

    req_info.wrap_mask = wrap_mask[LineOffW-1:BeatOffW];
    req_info.first = req_info.byte_lo[LineOffW-1-:BeatIdxW];
    req_info.last = beat_idx_t'((req_info.byte_end - byte_end_t'(1)) >> BeatOffW);
  end

  always_comb begin
    trk_alloc = '0;
    if (accept) begin
      trk_alloc[alloc_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_valid_q <= 1'b0;
      lk_q       <= '0;
    end else if (lk_free) begin
      lk_valid_q <= accept;
      if (accept) begin
        lk_q.pair <= req_pair;
        lk_q.line <= req_info.line;
        lk_q.tag  <= alloc_idx;
      end
    end
  end

  assign lk_valid_o = lk_valid_q;
  assign lk_o = lk_q;

  // request order per pair
  logic [NumPairs-1:0]                order_push;
  logic [NumPairs-1:0]                order_push_ready;
  logic [NumPairs-1:0]                order_valid;
  trk_t [NumPairs-1:0]                order_head;
  logic [NumPairs-1:0]                order_pop;
  // verilator lint_off UNUSEDSIGNAL
  // every queue holds all trackers, so its count is not needed
  logic [NumPairs-1:0][QueueCntW-1:0] order_count;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar p = 0; p < NumPairs; p++) begin : gen_order
    assign order_push[p] = accept && (req_pair == pair_t'(p));

    eb_fifo #(
        .Width(MgrTrkW),
        .Depth(NumTrk)
    ) u_order (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (discard_i[p]),
        .push_valid_i(order_push[p]),
        .push_data_i (alloc_idx),
        .push_ready_o(order_push_ready[p]),
        .pop_valid_o (order_valid[p]),
        .pop_data_o  (order_head[p]),
        .pop_ready_i (order_pop[p]),
        .count_o     (order_count[p])
    );
  end

  // overlay and full-cover decision
  logic                    ovd_valid_q;
  trk_t                    ovd_tag_q;
  line_mask_t              ovd_mask_q;
  pair_t                   ovd_pair;
  line_mask_t              ovd_want;
  logic                    ovd_cover;
  logic                    ovd_stale;
  logic                    ovd_miss;
  logic       [OvRamW-1:0] ov_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovd_valid_q <= 1'b0;
    end else begin
      ovd_valid_q <= ov_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ov_valid_i) begin
      ovd_tag_q  <= ov_i.tag;
      ovd_mask_q <= ov_i.mask;
    end
  end

  assign ovd_pair = info_q[ovd_tag_q].pair;

  always_comb begin
    for (int b = 0; b < LineBytes; b++) begin
      ovd_want[b] = (ByteEndW'(b) >= byte_end_t'(info_q[ovd_tag_q].byte_lo)) &&
                    (ByteEndW'(b) < info_q[ovd_tag_q].byte_end);
    end
  end

  assign ovd_cover = ((ovd_mask_q & ovd_want) == ovd_want);
  assign ovd_stale = stale_q[ovd_tag_q] || discard_i[in_build(ovd_pair)];
  assign ovd_miss  = ovd_valid_q && !ovd_stale && !ovd_cover;

  always_comb begin
    trk_ov = '0;
    if (ovd_valid_q) begin
      trk_ov[ovd_tag_q] = 1'b1;
    end
  end

  eb_ram_1r1w #(
      .Depth(NumTrk),
      .Width(OvRamW)
  ) u_ov_ram (
      .clk_i  (clk_i),
      .we_i   (ov_valid_i),
      .waddr_i(ov_i.tag),
      .wdata_i({ov_i.mask, ov_i.data}),
      .re_i   (out_issue),
      .raddr_i(out_tag),
      .rdata_o(ov_rdata)
  );

  // manager reads, queued per pair in request order
  trk_t       [NumPairs-1:0] mrd_head;
  line_addr_t [NumPairs-1:0] mrd_head_line;
  beat_idx_t  [NumPairs-1:0] mrd_head_first;
  beat_idx_t  [NumPairs-1:0] mrd_head_last;

  for (genvar p = 0; p < NumPairs; p++) begin : gen_mrd_head
    assign mrd_head_line[p]  = info_q[mrd_head[p]].line;
    assign mrd_head_first[p] = info_q[mrd_head[p]].first;
    assign mrd_head_last[p]  = info_q[mrd_head[p]].last;
  end

  eb_fwd_mrd #(
      .NumTrk(NumTrk)
  ) u_mrd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (ovd_miss),
      .push_pair_i (ovd_pair),
      .push_tag_i  (ovd_tag_q),
      .head_tag_o  (mrd_head),
      .head_line_i (mrd_head_line),
      .head_first_i(mrd_head_first),
      .head_last_i (mrd_head_last),
      .mrd_valid_o (mrd_valid_o),
      .mrd_o       (mrd_o),
      .mrd_ready_i (mrd_ready_i),
      .issue_o     (trk_mrd_issue),
      .discard_i   (discard_i)
  );

  // manager data, written by tracker and beat of the line
  logic                     rsp_valid_q;
  mrd_rsp_t                 rsp_q;
  logic                     rsp_deny_q;
  beat_idx_t                rsp_beat;
  logic      [DataRamW-1:0] mem_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= mrd_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mrd_rsp_valid_i) begin
      rsp_q      <= mrd_rsp_i;
      rsp_deny_q <= mrd_rsp_deny_i;
    end
  end

  assign rsp_beat = info_q[rsp_q.tag].first + recv_q[rsp_q.tag][BeatIdxW-1:0];

  always_comb begin
    trk_beat = '0;
    trk_last_beat = '0;
    if (rsp_valid_q) begin
      trk_beat[rsp_q.tag] = 1'b1;
      trk_last_beat[rsp_q.tag] = rsp_q.last;
    end
  end

  eb_ram_1r1w #(
      .Depth(DataRamDepth),
      .Width(DataRamW)
  ) u_data_ram (
      .clk_i  (clk_i),
      .we_i   (rsp_valid_q),
      .waddr_i({rsp_q.tag, rsp_beat}),
      .wdata_i({rsp_q.resp, rsp_q.data}),
      .re_i   (out_issue),
      .raddr_i({out_tag, out_beat}),
      .rdata_o(mem_rdata)
  );

  // responses in request order, one beat a cycle over all pairs
  beat_idx_t [NumPairs-1:0]              beat_q;
  logic      [NumPairs-1:0]              beat_ready;
  beat_idx_t [NumPairs-1:0]              beat_line;
  line_off_t [NumPairs-1:0]              wrap;
  logic      [NumPairs-1:0]              beat_final;
  logic      [NumPairs-1:0]              out_inflight;
  logic      [NumPairs-1:0][OutCntW-1:0] out_count;

  logic                                  out_any;
  logic      [NumPairs-1:0]              out_gnt;
  pair_t                                 out_pair;

  logic                                  rd_valid_q;
  pair_t                                 rd_pair_q;
  logic                                  rd_gen_q;
  core_id_t                              rd_id;
  logic                                  rd_last_q;
  logic                                  rd_hit_q;
  beat_idx_t                             rd_beat_q;

  for (genvar p = 0; p < NumPairs; p++) begin : gen_beat
    trk_t      head;
    line_off_t step;
    beat_idx_t order;

    assign head = order_head[p];
    assign step = line_off_t'(line_off_t'(beat_q[p]) << info_q[head].size);
    // the mask bits below a beat only reach bits that the shift drops
    assign wrap[p] = {info_q[head].wrap_mask, BeatOffW'(0)};
    assign beat_line[p] = beat_idx_t'(((info_q[head].aligned & ~wrap[p]) |
                                       ((info_q[head].aligned + step) & wrap[p])) >> BeatOffW);
    assign order = beat_line[p] - info_q[head].first;
    assign beat_final[p] = (beat_q[p] == info_q[head].len);
    assign out_inflight[p] = rd_valid_q && (rd_pair_q == pair_t'(p));

    assign beat_ready[p] = order_valid[p] && !discard_i[p] && ov_done_q[head] &&
                           (hit_q[head] || (recv_q[head] > recv_t'(order))) &&
                           (32'(out_count[p]) + 32'(out_inflight[p]) < OutDepth);
  end

  eb_rr_arb #(
      .N(NumPairs)
  ) u_out_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (beat_ready),
      .advance_i(out_issue),
      .valid_o  (out_any),
      .gnt_o    (out_gnt),
      .idx_o    (out_pair)
  );

  assign out_issue = out_any;
  assign out_tag   = order_head[in_build(out_pair)];
  assign out_beat  = beat_line[in_build(out_pair)];

  always_comb begin
    order_pop = '0;
    trk_out_last = '0;
    if (out_issue && beat_final[in_build(out_pair)]) begin
      order_pop[out_pair]   = 1'b1;
      trk_out_last[out_tag] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else begin
      for (int p = 0; p < NumPairs; p++) begin
        if (discard_i[p]) begin
          beat_q[p] <= '0;
        end else if (out_gnt[p]) begin
          beat_q[p] <= beat_final[p] ? '0 : beat_q[p] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= out_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_issue) begin
      rd_pair_q <= out_pair;
      rd_gen_q  <= info_q[out_tag].gen;
      rd_last_q <= beat_final[in_build(out_pair)];
      rd_hit_q  <= hit_q[out_tag];
      rd_beat_q <= out_beat;
    end
  end

  // byte merge and the response queues
  eb_fwd_out #(
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_valid_i (rd_valid_q),
      .rd_pair_i  (rd_pair_q),
      .rd_id_i    (rd_id),
      .rd_gen_i   (rd_gen_q),
      .rd_last_i  (rd_last_q),
      .rd_hit_i   (rd_hit_q),
      .rd_beat_i  (rd_beat_q),
      .ov_mask_i  (ov_rdata[OvRamW-1:LineW]),
      .ov_data_i  (ov_rdata[LineW-1:0]),
      .mem_rdata_i(mem_rdata),
      .discard_i  (discard_i),
      .rsp_valid_o(rsp_valid_o),
      .rsp_o      (rsp_o),
      .rsp_ready_i(rsp_ready_i),
      .count_o    (out_count)
  );

  // unpin, one tag a cycle
  logic unpin_any;
  logic [NumTrk-1:0] unpin_gnt;
  trk_t unpin_idx;
  logic unpin_valid_q;
  trk_t unpin_q;

  eb_rr_arb #(
      .N(NumTrk)
  ) u_unpin_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (unpin_pend_q),
      .advance_i(unpin_any),
      .valid_o  (unpin_any),
      .gnt_o    (unpin_gnt),
      .idx_o    (unpin_idx)
  );

  assign trk_unpin_emit = unpin_any ? unpin_gnt : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unpin_valid_q <= 1'b0;
      unpin_q       <= '0;
    end else begin
      unpin_valid_q <= unpin_any;
      if (unpin_any) begin
        unpin_q <= unpin_idx;
      end
    end
  end

  assign unpin_valid_o = unpin_valid_q;
  assign unpin_o = unpin_q;

  // tracker updates
  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      trk_discard[t] = busy_q[t] && discard_i[in_build(info_q[t].pair)];
      trk_mrd_drop[t] = trk_discard[t] && mrd_wait_q[t];
      trk_unpin_set[t] = (trk_ov[t] && (ovd_stale || ovd_cover)) || trk_mrd_drop[t] ||
                         trk_last_beat[t];
      trk_free[t] = busy_q[t] && ov_done_q[t] && !mrd_wait_q[t] && !mrd_out_q[t] &&
                    !unpin_pend_q[t] && unpinned_q[t] && (out_done_q[t] || stale_q[t]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      stale_q      <= '0;
      ov_done_q    <= '0;
      hit_q        <= '0;
      mrd_wait_q   <= '0;
      mrd_out_q    <= '0;
      unpin_pend_q <= '0;
      unpinned_q   <= '0;
      out_done_q   <= '0;
      recv_q       <= '0;
    end else begin
      for (int t = 0; t < NumTrk; t++) begin
        if (trk_alloc[t] || trk_free[t]) begin
          busy_q[t]       <= trk_alloc[t];
          stale_q[t]      <= 1'b0;
          ov_done_q[t]    <= 1'b0;
          hit_q[t]        <= 1'b0;
          mrd_wait_q[t]   <= 1'b0;
          mrd_out_q[t]    <= 1'b0;
          unpin_pend_q[t] <= 1'b0;
          unpinned_q[t]   <= 1'b0;
          out_done_q[t]   <= 1'b0;
          recv_q[t]       <= '0;
        end else begin
          if (trk_discard[t]) begin
            stale_q[t] <= 1'b1;
          end
          if (trk_ov[t]) begin
            ov_done_q[t]  <= 1'b1;
            hit_q[t]      <= ovd_cover && !ovd_stale;
            mrd_wait_q[t] <= ovd_miss;
          end
          if (trk_mrd_drop[t]) begin
            mrd_wait_q[t] <= 1'b0;
          end
          if (trk_mrd_issue[t]) begin
            mrd_wait_q[t] <= 1'b0;
            mrd_out_q[t]  <= 1'b1;
          end
          if (trk_beat[t]) begin
            recv_q[t] <= recv_q[t] + 1'b1;
          end
          if (trk_last_beat[t]) begin
            mrd_out_q[t] <= 1'b0;
          end
          if (trk_unpin_set[t]) begin
            unpin_pend_q[t] <= 1'b1;
            unpinned_q[t]   <= 1'b1;
          end else if (trk_unpin_emit[t]) begin
            unpin_pend_q[t] <= 1'b0;
          end
          if (trk_out_last[t]) begin
            out_done_q[t] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < NumTrk; t++) begin
      if (trk_alloc[t]) begin
        info_q[t] <= req_info;
      end
    end
  end

  // The core id of a read reaches no output and is kept for the capture unit's order check in
  // simulation only.
`ifndef EB_NO_SVA
  core_id_t [NumTrk-1:0] id_q;
  core_id_t              rd_id_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < NumTrk; t++) begin
      if (trk_alloc[t]) begin
        id_q[t] <= req_sel.id;
      end
    end
    if (out_issue) begin
      rd_id_q <= id_q[out_tag];
    end
  end

  assign rd_id = rd_id_q;
`else
  assign rd_id = '0;
`endif

  // manager error records, one for the first failing beat of each read
  eb_fwd_err #(
      .NumTrk(NumTrk)
  ) u_err (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .trk_alloc_i(trk_alloc),
      .rsp_valid_i(rsp_valid_q),
      .rsp_deny_i (rsp_deny_q),
      .rsp_tag_i  (rsp_q.tag),
      .rsp_resp_i (rsp_q.resp),
      .rsp_pair_i (info_q[rsp_q.tag].pair),
      .rsp_addr_i ({info_q[rsp_q.tag].line, info_q[rsp_q.tag].first, BeatOffW'(0)}),
      .err_o      (err_o)
  );

  // checks
  for (genvar p = 0; p < NumPairs; p++) begin : gen_checks
    `EB_ASSERT(ReqBurstLegal,
               req_valid_i[p] && req_ready_o[p] |->
               (req_i[p].len < 8'(MaxCoreBeats)) && (req_i[p].size <= 3'(MaxSize)) &&
               ((req_i[p].burst == BurstIncr) || (req_i[p].burst == BurstWrap)))
    `EB_ASSERT(ReqWithinLine,
               req_valid_i[p] && req_ready_o[p] && (req_pair == pair_t'(p)) |->
               (req_info.byte_end <= byte_end_t'(LineBytes)))
    `EB_ASSERT(OrderNeverFull, order_push[p] |-> order_push_ready[p])
    `EB_ASSERT(
        RspHeld,
        rsp_valid_o[p] && !rsp_ready_i[p] ##1 !discard_i[p] |-> rsp_valid_o[p] && $stable(rsp_o[p]))
    `EB_ASSERT(ReqOnlyIfValid, req_ready_o[p] && req_valid_i[p] |-> req_gnt[p])
  end

  `EB_ASSERT(OneAcceptPerCycle, $onehot0(req_valid_i & req_ready_o))
  `EB_ASSERT(LookupHeld, lk_valid_o && !lk_ready_i |=> lk_valid_o && $stable(lk_o))
  `EB_ASSERT(OverlayForBusy, ov_valid_i |-> busy_q[ov_i.tag] && !ov_done_q[ov_i.tag])
  `EB_ASSERT(
      DataForIssued,
      mrd_rsp_valid_i |-> busy_q[mrd_rsp_i.tag] && mrd_out_q[mrd_rsp_i.tag] && (info_q[mrd_rsp_i.tag].pair == mrd_rsp_pair_i))
  `EB_ASSERT(LastBeatCounted, rsp_valid_q |-> rsp_q.last == (rsp_beat == info_q[rsp_q.tag].last))
  `EB_ASSERT(UnpinOnce, (trk_unpin_set & unpinned_q) == '0)
  `EB_ASSERT(UnpinOfBusy, (trk_unpin_emit & ~busy_q) == '0)
  `EB_ASSERT(FreeAfterUnpin, (trk_free & unpin_pend_q) == '0)
  `EB_ASSERT(AllocOfIdle, (trk_alloc & busy_q) == '0)
  `EB_ASSERT(ErrOfIssued, u_err.fail |-> busy_q[rsp_q.tag] && mrd_out_q[rsp_q.tag])


endmodule
