`include "eb_assert.svh"

module eb_drain
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic early_rst_ni,

    // manager port
    output mgr_req_t mgr_req_o,
    input  mgr_rsp_t mgr_rsp_i,

    // configuration
    input pair_cfg_t [NumPairs-1:0] cfg_i,
    input fw_table_t                fw_i,
    input logic      [NumPairs-1:0] favour_i,

    // committed lines
    input  logic        [NumPairs-1:0] cand_valid_i,
    input  drain_cand_t [NumPairs-1:0] cand_i,
    output logic                       pick_valid_o,
    output pair_t                      pick_o,
    input  logic                       pick_ready_i,
    input  logic                       line_valid_i,
    input  drain_line_t                line_i,
    output logic                       line_ready_o,
    output logic                       free_valid_o,
    output line_idx_t                  free_o,

    // released device writes
    input  logic     [NumPairs-1:0] dwr_valid_i,
    input  mwr_req_t [NumPairs-1:0] dwr_i,
    output logic     [NumPairs-1:0] dwr_ready_o,
    output logic     [NumPairs-1:0] dwr_rsp_valid_o,
    output mwr_rsp_t                dwr_rsp_o,

    // cacheable reads for fwd
    input  logic     [NumPairs-1:0] frd_valid_i,
    input  mrd_req_t [NumPairs-1:0] frd_i,
    output logic     [NumPairs-1:0] frd_ready_o,
    output logic                    frd_rsp_valid_o,
    output pair_t                   frd_rsp_pair_o,
    output mrd_rsp_t                frd_rsp_o,
    output logic                    frd_rsp_deny_o,

    // device reads for eb_io
    input  logic     [NumPairs-1:0] ird_valid_i,
    input  mrd_req_t [NumPairs-1:0] ird_i,
    output logic     [NumPairs-1:0] ird_ready_o,
    output logic                    ird_rsp_valid_o,
    output pair_t                   ird_rsp_pair_o,
    output mrd_rsp_t                ird_rsp_o,
    output logic                    ird_rsp_deny_o,

    // accounting and errors
    output logic     [NumPairs-1:0][DrainIncW-1:0] drained_o,
    output err_evt_t                               err_o
);

  // lines picked and not yet sent, enough to keep one-beat lines streaming past the pick-to-data loop
  localparam int unsigned LineBufDepth = 12;
  localparam int unsigned InflightW = $clog2(LineBufDepth + 1);
  localparam int unsigned FifoCntW = $clog2(LineBufDepth + 1);

  // bursts that may hold unsent w beats, the offered aw counted, kept low so that few beats
  // follow a firewall change
  localparam int unsigned AwLead = 3;

  // memory attributes: normal non-cacheable bufferable for lines, device non-bufferable for eb_io
  localparam logic [3:0] CacheNormal = 4'b0011;
  localparam logic [3:0] CacheDevice = 4'b0000;
  localparam logic [2:0] ProtData = 3'b000;

  // ecc words of a beat, and the line's byte mask as the word after its data
  localparam int unsigned WordsPerBeat = DataW / EccDataW;
  localparam int unsigned WordBytes = EccDataW / 8;
  localparam int unsigned MaskWord = LineW / EccDataW;

  typedef struct packed {
    data_t data;
    strb_t strb;
  } beat_t;

  typedef beat_t [BeatsPerLine-1:0] burst_data_t;

  typedef struct packed {
    logic       dev;
    logic       skip;
    pair_t      pair;
    line_idx_t  line;
    trk_t       tag;
    addr_t      addr;
    beat_idx_t  len;
    logic [2:0] size;
    axi_burst_e burst;
  } wmeta_t;

  typedef struct packed {
    logic      dev;
    pair_t     pair;
    line_idx_t line;
    trk_t      tag;
    addr_t     addr;
  } wtrk_t;

  // picking
  logic                                         room;
  logic                                         fire;
  logic                                         dwr_start;
  pair_t                                        dwr_pair;
  logic        [   InflightW-1:0]               inflight_d;
  logic        [   InflightW-1:0]               inflight_q;

  // device write assembly
  logic                                         asm_busy_q;
  logic                                         asm_full_q;
  pair_t                                        asm_pair_q;
  beat_idx_t                                    asm_cnt_q;
  wmeta_t                                       asm_meta_q;
  burst_data_t                                  asm_data_q;
  logic                                         asm_push;
  logic                                         dwr_fire;

  // ingress
  logic                                         line_fire;
  burst_data_t                                  line_beats;
  logic                                         line_written;
  burst_data_t                                  buf_push_data;
  logic                                         buf_push_ready;
  logic                                         buf_valid;
  burst_data_t                                  buf_head;
  data_t       [BeatsPerLine-1:0]               buf_data;
  strb_t       [BeatsPerLine-1:0]               buf_strb;
  logic                                         buf_pop;
  logic        [    FifoCntW-1:0]               buf_count;
  logic        [BeatsPerLine-1:0]               beat_push_ready;
  logic        [BeatsPerLine-1:0]               beat_valid;
  logic        [BeatsPerLine-1:0][FifoCntW-1:0] beat_count;
  wmeta_t                                       in_meta;

  // commands
  logic                                         cmd_push;
  logic                                         cmd_push_ready;
  logic                                         cmd_valid;
  wmeta_t                                       cmd_head;
  logic                                         cmd_pop;
  logic        [    FifoCntW-1:0]               cmd_count;

  // firewall check ahead of the address channel
  logic        [  NumRegions-1:0]               head_hit;
  logic        [  NumRegions-1:0]               head_allow;
  logic                                         head_first_valid;
  logic        [  RegionIdxW-1:0]               head_first_idx;
  logic                                         head_allowed;
  logic        [  NumRegions-1:0]               chk_hit;
  logic        [  NumRegions-1:0]               chk_allow;
  logic                                         chk_first_valid;
  logic        [  RegionIdxW-1:0]               chk_first_idx;
  logic                                         chk_allowed;
  logic                                         chk_valid_q;
  wmeta_t                                       chk_q;
  logic                                         chk_allowed_q;
  logic                                         chk_pass;
  logic                                         chk_load;

  // address channel and trackers
  logic                                         aw_valid_q;
  mgr_ax_t                                      aw_q;
  logic                                         aw_free;
  logic                                         aw_load;
  logic                                         aw_fire;
  logic                                         aw_lead;
  logic                                         drop;
  logic        [   MgrWrites-1:0]               busy_d;
  logic        [   MgrWrites-1:0]               busy_q;
  wtrk_t       [   MgrWrites-1:0]               trk_q;
  logic                                         trk_valid;
  logic        [     MgrTrkW-1:0]               trk_idx;

  // data channel
  logic                                         order_push;
  logic                                         order_pass;
  pair_t                                        order_pair;
  beat_idx_t                                    order_len;
  logic        [    FifoCntW-1:0]               order_count;
  logic                                         held_last;

  // responses
  logic                                         b_fire;
  logic                                         b_valid_q;
  logic                                         b_ready_q;
  trk_t                                         b_trk_q;
  axi_resp_e                                    b_resp_q;
  wtrk_t                                        b_meta;
  logic                                         b_err;
  logic                                         free_valid_q;
  line_idx_t                                    free_q;
  logic        [    NumPairs-1:0]               dwr_rsp_valid_q;
  mwr_rsp_t                                     dwr_rsp_q;
  err_evt_t                                     err_d;
  err_evt_t                                     err_q;

  // reads
  logic                                         rd_err_req;
  logic                                         rd_err_gnt;
  err_evt_t                                     rd_err;

  // a pair number past the build reads entry 0
  function automatic pair_t in_build(pair_t pair);
    return (32'(pair) < NumPairs) ? pair : pair_t'(0);
  endfunction

  // pair selection
  assign room = rst_ni && (inflight_q < InflightW'(LineBufDepth));

  eb_drain_dwrr u_dwrr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .room_i      (room),
      .favour_i    (favour_i),
      .cand_valid_i(cand_valid_i),
      .cand_i      (cand_i),
      .dwr_valid_i (dwr_valid_i),
      .dwr_i       (dwr_i),
      .dwr_busy_i  (asm_busy_q),
      .pick_valid_o(pick_valid_o),
      .pick_o      (pick_o),
      .pick_ready_i(pick_ready_i),
      .dwr_start_o (dwr_start),
      .dwr_pair_o  (dwr_pair),
      .fire_o      (fire)
  );

  assign inflight_d = inflight_q + InflightW'(fire) - InflightW'(buf_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_d;
    end
  end

  // device write assembly
  always_comb begin
    dwr_ready_o = '0;
    if (rst_ni && asm_busy_q && !asm_full_q) begin
      dwr_ready_o[asm_pair_q] = 1'b1;
    end
  end

  assign dwr_fire = dwr_valid_i[in_build(asm_pair_q)] && dwr_ready_o[in_build(asm_pair_q)];
  assign asm_push = asm_full_q && !line_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_busy_q <= 1'b0;
      asm_full_q <= 1'b0;
      asm_pair_q <= '0;
      asm_cnt_q  <= '0;
    end else begin
      if (dwr_start) begin
        asm_busy_q <= 1'b1;
        asm_pair_q <= dwr_pair;
        asm_cnt_q  <= '0;
      end else if (asm_push) begin
        asm_busy_q <= 1'b0;
        asm_full_q <= 1'b0;
      end else if (dwr_fire) begin
        asm_cnt_q <= asm_cnt_q + 1'b1;
        if (dwr_i[in_build(asm_pair_q)].last) begin
          asm_full_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dwr_fire) begin
      asm_data_q[asm_cnt_q].data <= dwr_i[in_build(asm_pair_q)].data;
      asm_data_q[asm_cnt_q].strb <= dwr_i[in_build(asm_pair_q)].strb;
      if (asm_cnt_q == '0) begin
        asm_meta_q.dev   <= 1'b1;
        asm_meta_q.skip  <= 1'b0;
        asm_meta_q.pair  <= asm_pair_q;
        asm_meta_q.line  <= '0;
        asm_meta_q.tag   <= dwr_i[in_build(asm_pair_q)].tag;
        asm_meta_q.addr  <= dwr_i[in_build(asm_pair_q)].addr;
        asm_meta_q.len   <= dwr_i[in_build(asm_pair_q)].len[BeatIdxW-1:0];
        asm_meta_q.size  <= dwr_i[in_build(asm_pair_q)].size;
        asm_meta_q.burst <= dwr_i[in_build(asm_pair_q)].burst;
      end
    end
  end

  // line beats from the first written beat on. An uncorrectable word loses its strobes here, so
  // none of its bytes is written.
  always_comb begin
    beat_idx_t beat;
    line_written = 1'b0;
    for (int k = 0; k < BeatsPerLine; k++) begin
      beat = line_i.first + beat_idx_t'(k);
      line_beats[k].data = line_i.data[DataW*32'(beat)+:DataW];
      line_beats[k].strb = line_i.mask[StrbW*32'(beat)+:StrbW];
      for (int w = 0; w < WordsPerBeat; w++) begin
        if (line_i.uncorr[WordsPerBeat*32'(beat)+w]) begin
          line_beats[k].strb[w*WordBytes+:WordBytes] = '0;
        end
      end
      if ((beat_idx_t'(k) <= line_i.last - line_i.first) && (line_beats[k].strb != '0)) begin
        line_written = 1'b1;
      end
    end
  end

  assign line_ready_o = rst_ni && buf_push_ready;
  assign line_fire    = line_valid_i && line_ready_o;

  always_comb begin
    if (line_valid_i) begin
      buf_push_data = line_beats;
      in_meta.dev   = 1'b0;
      // nothing is written of a line whose byte mask, or every written byte, is uncorrectable
      in_meta.skip  = line_i.uncorr[MaskWord] || !line_written;
      in_meta.pair  = line_i.pair;
      in_meta.line  = line_i.line;
      in_meta.tag   = '0;
      in_meta.addr  = {line_i.addr, line_i.first, BeatOffW'(0)};
      in_meta.len   = line_i.last - line_i.first;
      in_meta.size  = 3'(BeatOffW);
      in_meta.burst = BurstIncr;
    end else begin
      buf_push_data = asm_data_q;
      in_meta       = asm_meta_q;
    end
  end

  // one buffer per beat position, moved in lockstep, to keep each array within the flop limit
  for (genvar k = 0; k < BeatsPerLine; k++) begin : g_beat_buf
    eb_fifo #(
        .Width($bits(beat_t)),
        .Depth(LineBufDepth)
    ) u_beat_buf (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .push_valid_i(line_fire || asm_push),
        .push_data_i (buf_push_data[k]),
        .push_ready_o(beat_push_ready[k]),
        .pop_valid_o (beat_valid[k]),
        .pop_data_o  (buf_head[k]),
        .pop_ready_i (buf_pop),
        .count_o     (beat_count[k])
    );
  end

  assign buf_push_ready = beat_push_ready[0];
  assign buf_valid      = beat_valid[0];
  assign buf_count      = beat_count[0];

  eb_fifo #(
      .Width($bits(wmeta_t)),
      .Depth(LineBufDepth)
  ) u_cmd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(cmd_push),
      .push_data_i (in_meta),
      .push_ready_o(cmd_push_ready),
      .pop_valid_o (cmd_valid),
      .pop_data_o  (cmd_head),
      .pop_ready_i (cmd_pop),
      .count_o     (cmd_count)
  );

  assign cmd_push = line_fire || asm_push;

  // firewall check of the queue head as it moves into the check stage
  eb_drain_fw u_fw_head (
      .fw_i    (fw_i),
      .page_i  (cmd_head.addr[AddrW-1:RegionGranW]),
      .domain_i(cfg_i[in_build(cmd_head.pair)].domain),
      .hit_o   (head_hit),
      .allow_o (head_allow)
  );

  eb_find_first #(
      .Width(NumRegions)
  ) u_head_first (
      .vec_i  (head_hit),
      .valid_o(head_first_valid),
      .idx_o  (head_first_idx)
  );

  assign head_allowed = head_first_valid && head_allow[head_first_idx];

  // the command waiting in the check stage is checked again every cycle, so that a firewall
  // change reaches a write the drain already holds
  eb_drain_fw u_fw_chk (
      .fw_i    (fw_i),
      .page_i  (chk_q.addr[AddrW-1:RegionGranW]),
      .domain_i(cfg_i[in_build(chk_q.pair)].domain),
      .hit_o   (chk_hit),
      .allow_o (chk_allow)
  );

  eb_find_first #(
      .Width(NumRegions)
  ) u_chk_first (
      .vec_i  (chk_hit),
      .valid_o(chk_first_valid),
      .idx_o  (chk_first_idx)
  );

  assign chk_allowed = chk_first_valid && chk_allow[chk_first_idx];
  assign chk_pass    = chk_allowed_q && !chk_q.skip;
  assign chk_load    = cmd_valid && (!chk_valid_q || aw_load || drop);
  assign cmd_pop     = chk_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_valid_q <= 1'b0;
    end else if (chk_load) begin
      chk_valid_q <= 1'b1;
    end else if (aw_load || drop) begin
      chk_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chk_load) begin
      chk_q         <= cmd_head;
      chk_allowed_q <= head_allowed;
    end else begin
      chk_allowed_q <= chk_allowed;
    end
  end

  // Address channel. aw_ready only frees the AW register, the check stage behind it and a place
  // in the data order. The tracker entry is written whenever a burst waits, because the entry is
  // free. A refused burst waits for an idle channel to keep the data order.
  eb_find_first #(
      .Width(MgrWrites)
  ) u_trk_first (
      .vec_i  (~busy_q),
      .valid_o(trk_valid),
      .idx_o  (trk_idx)
  );

  assign aw_free = !aw_valid_q || mgr_rsp_i.aw_ready;
  assign aw_fire = aw_valid_q && mgr_rsp_i.aw_ready;
  assign aw_lead = (order_count + FifoCntW'(held_last)) < FifoCntW'(AwLead);
  assign aw_load = chk_valid_q && chk_pass && aw_free && trk_valid && aw_lead;
  assign drop = chk_valid_q && !chk_pass && !aw_valid_q && !b_valid_q && !rd_err_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q       <= '0;
    end else begin
      if (aw_free) begin
        aw_valid_q <= aw_load;
      end
      if (aw_load) begin
        aw_q.id    <= {chk_q.pair, trk_idx};
        aw_q.addr  <= chk_q.addr;
        aw_q.len   <= 8'(chk_q.len);
        aw_q.size  <= chk_q.size;
        aw_q.burst <= chk_q.burst;
        aw_q.lock  <= 1'b0;
        aw_q.cache <= chk_q.dev ? CacheDevice : CacheNormal;
        aw_q.prot  <= ProtData;
      end
    end
  end

  always_comb begin
    busy_d = busy_q;
    if (b_valid_q) begin
      busy_d[b_trk_q] = 1'b0;
    end
    if (aw_load) begin
      busy_d[trk_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chk_valid_q && trk_valid) begin
      trk_q[trk_idx].dev  <= chk_q.dev;
      trk_q[trk_idx].pair <= chk_q.pair;
      trk_q[trk_idx].line <= chk_q.line;
      trk_q[trk_idx].tag  <= chk_q.tag;
      trk_q[trk_idx].addr <= chk_q.addr;
    end
  end

  // data order follows the address channel, and a burst's beats wait for its AW to be taken
  assign order_push = aw_load || drop;
  assign order_pass = chk_pass;
  assign order_pair = chk_q.pair;
  assign order_len  = chk_q.len;

  always_comb begin
    for (int k = 0; k < BeatsPerLine; k++) begin
      buf_data[k] = buf_head[k].data;
      buf_strb[k] = buf_head[k].strb;
    end
  end

  eb_drain_wdata #(
      .Depth(LineBufDepth)
  ) u_wdata (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .order_push_i (order_push),
      .order_pass_i (order_pass),
      .order_pair_i (order_pair),
      .order_len_i  (order_len),
      .aw_fire_i    (aw_fire),
      .order_count_o(order_count),
      .held_last_o  (held_last),
      .buf_valid_i  (buf_valid),
      .buf_data_i   (buf_data),
      .buf_strb_i   (buf_strb),
      .buf_pop_o    (buf_pop),
      .w_o          (mgr_req_o.w),
      .w_valid_o    (mgr_req_o.w_valid),
      .w_ready_i    (mgr_rsp_i.w_ready),
      .drained_o    (drained_o)
  );

  // write responses, registered before the tracker is freed or read
  assign b_fire = mgr_rsp_i.b_valid && mgr_req_o.b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_trk_q   <= '0;
      b_resp_q  <= RespOkay;
    end else begin
      b_valid_q <= b_fire;
      if (b_fire) begin
        b_trk_q  <= mgr_rsp_i.b.id[MgrTrkW-1:0];
        b_resp_q <= mgr_rsp_i.b.resp;
      end
    end
  end

  assign b_meta     = trk_q[b_trk_q];
  assign b_err      = b_valid_q && (b_resp_q == RespSlvErr || b_resp_q == RespDecErr);
  // error records: write responses, then refused reads, then refused writes
  assign rd_err_gnt = !b_err;

  // frees, device write answers and error records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q    <= 1'b0;
      free_q          <= '0;
      dwr_rsp_valid_q <= '0;
      dwr_rsp_q       <= '0;
      err_q           <= '0;
    end else begin
      free_valid_q    <= 1'b0;
      dwr_rsp_valid_q <= '0;
      err_q           <= err_d;
      if (b_valid_q) begin
        if (b_meta.dev) begin
          dwr_rsp_valid_q[b_meta.pair] <= 1'b1;
          dwr_rsp_q.tag                <= b_meta.tag;
          dwr_rsp_q.resp               <= b_resp_q;
        end else begin
          free_valid_q <= 1'b1;
          free_q       <= b_meta.line;
        end
      end else if (drop) begin
        if (chk_q.dev) begin
          dwr_rsp_valid_q[chk_q.pair] <= 1'b1;
          dwr_rsp_q.tag               <= chk_q.tag;
          dwr_rsp_q.resp              <= RespSlvErr;
        end else begin
          free_valid_q <= 1'b1;
          free_q       <= chk_q.line;
        end
      end
    end
  end

  always_comb begin
    err_d = '0;
    if (b_err) begin
      err_d.valid = 1'b1;
      err_d.kind  = ErrMgrResp;
      err_d.pair  = b_meta.pair;
      err_d.addr  = b_meta.addr;
    end else if (rd_err_req) begin
      err_d = rd_err;
    end else if (drop && !chk_allowed_q) begin
      err_d.valid = 1'b1;
      err_d.kind  = ErrFirewall;
      err_d.pair  = chk_q.pair;
      err_d.addr  = chk_q.addr;
    end
  end

  assign free_valid_o    = free_valid_q;
  assign free_o          = free_q;
  assign dwr_rsp_valid_o = dwr_rsp_valid_q;
  assign dwr_rsp_o       = dwr_rsp_q;
  assign err_o           = err_q;

  // read path
  eb_drain_rd u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .early_rst_ni   (early_rst_ni),
      .cfg_i          (cfg_i),
      .fw_i           (fw_i),
      .ar_valid_o     (mgr_req_o.ar_valid),
      .ar_o           (mgr_req_o.ar),
      .ar_ready_i     (mgr_rsp_i.ar_ready),
      .r_valid_i      (mgr_rsp_i.r_valid),
      .r_i            (mgr_rsp_i.r),
      .r_ready_o      (mgr_req_o.r_ready),
      .frd_valid_i    (frd_valid_i),
      .frd_i          (frd_i),
      .frd_ready_o    (frd_ready_o),
      .frd_rsp_valid_o(frd_rsp_valid_o),
      .frd_rsp_pair_o (frd_rsp_pair_o),
      .frd_rsp_o      (frd_rsp_o),
      .frd_rsp_deny_o (frd_rsp_deny_o),
      .ird_valid_i    (ird_valid_i),
      .ird_i          (ird_i),
      .ird_ready_o    (ird_ready_o),
      .ird_rsp_valid_o(ird_rsp_valid_o),
      .ird_rsp_pair_o (ird_rsp_pair_o),
      .ird_rsp_o      (ird_rsp_o),
      .ird_rsp_deny_o (ird_rsp_deny_o),
      .err_req_o      (rd_err_req),
      .err_o          (rd_err),
      .err_gnt_i      (rd_err_gnt)
  );

  // manager write channels
  assign mgr_req_o.aw       = aw_q;
  assign mgr_req_o.aw_valid = aw_valid_q;
  assign mgr_req_o.b_ready  = b_ready_q;

  // B ready leaves from a register released a cycle ahead of rst_ni, so that it is high in the
  // first cycle after the release and the port does not share the unit's reset net
  always_ff @(posedge clk_i or negedge early_rst_ni) begin
    if (!early_rst_ni) begin
      b_ready_q <= 1'b0;
    end else begin
      b_ready_q <= 1'b1;
    end
  end

  // bursts owed data, for the check that w follows aw
`ifndef EB_NO_SVA
  localparam int unsigned OwedW = $clog2(MgrWrites + 2);

  logic [OwedW-1:0] w_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_owed_q <= '0;
    end else begin
      w_owed_q <= w_owed_q + OwedW'(aw_fire) -
          OwedW'(mgr_req_o.w_valid && mgr_rsp_i.w_ready && mgr_req_o.w.last);
    end
  end
`endif

  // axi handshakes
  `EB_ASSERT(BReadyOutOfReset, rst_ni |-> mgr_req_o.b_ready)
  `EB_ASSERT(aw_stable, mgr_req_o.aw_valid && !mgr_rsp_i.aw_ready |=> mgr_req_o.aw_valid && $stable
                        (mgr_req_o.aw))
  `EB_ASSERT(w_after_aw, mgr_req_o.w_valid |-> w_owed_q != '0)
  `EB_ASSERT(
      b_id_outstanding,
      mgr_rsp_i.b_valid |-> busy_q[mgr_rsp_i.b.id[MgrTrkW-1:0]] && (mgr_rsp_i.b.id[MgrIdW-1:MgrTrkW] == trk_q[mgr_rsp_i.b.id[MgrTrkW-1:0]].pair))

  // trackers and buffers
  `EB_ASSERT(aw_tracker_free, aw_load |-> !busy_q[trk_idx])
  `EB_ASSERT(w_owed_bound, w_owed_q <= OwedW'(MgrWrites))
  `EB_ASSERT(inflight_bound, inflight_q <= InflightW'(LineBufDepth))
  `EB_ASSERT(line_never_refused, line_valid_i |-> line_ready_o)
  `EB_ASSERT(cmd_never_full, cmd_push |-> cmd_push_ready)
  `EB_ASSERT(
      beat_bufs_lockstep,
      beat_count == {BeatsPerLine{beat_count[0]}} && (&beat_valid == |beat_valid) && (&beat_push_ready == |beat_push_ready))
  `EB_ASSERT(buf_covers_queues, buf_count >= cmd_count + FifoCntW'(chk_valid_q) + order_count)
  `EB_ASSERT(line_beats_ordered, line_valid_i |-> line_i.first <= line_i.last)

endmodule
