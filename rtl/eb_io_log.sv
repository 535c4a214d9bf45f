`include "eb_assert.svh"

module eb_io_log
  import eb_pkg::*;
#(
    parameter pair_t Pair = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // lookup by the count of the access
    input  count_t                 look_count_i,
    output logic                   hit_o,
    output logic   [IoLogIdxW-1:0] hit_idx_o,
    output logic                   hit_done_o,
    output logic   [          7:0] hit_len_o,

    // new entry, issued to the manager port unless filled locally
    output logic                     free_o,
    input  logic                     alloc_i,
    input  logic                     alloc_issue_i,
    input  count_t                   alloc_count_i,
    input  mrd_req_t                 alloc_req_i,
    output logic     [IoLogIdxW-1:0] alloc_idx_o,

    // device reads
    output logic     ird_valid_o,
    output mrd_req_t ird_o,
    input  logic     ird_ready_i,
    input  logic     ird_rsp_valid_i,
    input  mrd_rsp_t ird_rsp_i,

    // local result of a shared atomic or exclusive, one beat
    input logic                      put_i,
    input logic      [IoLogIdxW-1:0] put_idx_i,
    input data_t                     put_data_i,
    input axi_resp_e                 put_resp_i,

    // read of a logged beat, answered in the next cycle
    input  logic                      rd_i,
    input  logic      [IoLogIdxW-1:0] rd_idx_i,
    input  beat_idx_t                 rd_beat_i,
    output logic                      rd_valid_o,
    output data_t                     rd_data_o,
    output axi_resp_e                 rd_resp_o,
    output logic                      rd_fatal_o,

    // entry life
    input  epoch_view_t view_i,
    input  logic        fenced_i,
    output logic        busy_o,

    // errors
    input  inj_cfg_t inj_i,
    output logic     inj_done_o,
    output err_evt_t err_o
);

  localparam int unsigned Words = 3;
  localparam int unsigned RowW = Words * EccCodeW;
  localparam int unsigned Rows = IoLogEntries * BeatsPerLine;
  localparam int unsigned RowIdxW = $clog2(Rows);
  localparam int unsigned BitPosW = 7;
  localparam int unsigned RespW = $bits(axi_resp_e);

  typedef logic [IoLogIdxW-1:0] idx_t;
  typedef logic [RowIdxW-1:0] row_t;
  typedef logic [EccCodeW-1:0] code_t;

  // entry state
  logic      [IoLogEntries-1:0] valid_q;
  logic      [IoLogEntries-1:0] dead_q;
  logic      [IoLogEntries-1:0] done_q;
  logic      [IoLogEntries-1:0] issue_q;
  count_t    [IoLogEntries-1:0] count_q;
  beat_idx_t [IoLogEntries-1:0] recv_q;
  mrd_req_t  [IoLogEntries-1:0] req_q;

  logic      [IoLogEntries-1:0] busy;
  logic                         free_any;
  idx_t                         free_idx;

  assign busy = valid_q | dead_q;

  always_comb begin
    free_any = 1'b0;
    free_idx = '0;
    for (int e = IoLogEntries - 1; e >= 0; e--) begin
      if (!busy[e]) begin
        free_any = 1'b1;
        free_idx = idx_t'(e);
      end
    end
  end

  assign free_o = free_any;
  assign alloc_idx_o = free_idx;
  assign busy_o = |busy;

  // lookup
  always_comb begin
    hit_o = 1'b0;
    hit_idx_o = '0;
    for (int e = 0; e < IoLogEntries; e++) begin
      if (valid_q[e] && !dead_q[e] && (count_q[e] == look_count_i)) begin
        hit_o = 1'b1;
        hit_idx_o = idx_t'(e);
      end
    end
    hit_done_o = done_q[hit_idx_o];
    hit_len_o  = req_q[hit_idx_o].len;
  end

  // one issue at a time, the oldest pending entry first
  idx_t issue_idx;

  always_comb begin
    issue_idx = '0;
    for (int e = IoLogEntries - 1; e >= 0; e--) begin
      if (issue_q[e]) begin
        issue_idx = idx_t'(e);
      end
    end
  end

  assign ird_valid_o = |issue_q;
  always_comb begin
    ird_o = req_q[issue_idx];
    ird_o.tag = trk_t'(issue_idx);
  end

  // data writes, from the manager port or a local result
  idx_t      rsp_idx;
  logic      wr_en;
  row_t      wr_row;
  data_t     wr_data;
  axi_resp_e wr_resp;
  logic      wr_last;

  assign rsp_idx = idx_t'(ird_rsp_i.tag);

  always_comb begin
    wr_en = ird_rsp_valid_i || put_i;
    if (ird_rsp_valid_i) begin
      wr_row  = row_t'({rsp_idx, recv_q[rsp_idx]});
      wr_data = ird_rsp_i.data;
      // every error answer of the manager port reaches the core as slverr
      wr_resp = (ird_rsp_i.resp == RespOkay) ? RespOkay : RespSlvErr;
      wr_last = ird_rsp_i.last;
    end else begin
      wr_row  = row_t'({put_idx_i, beat_idx_t'(0)});
      wr_data = put_data_i;
      wr_resp = put_resp_i;
      wr_last = 1'b1;
    end
  end

  // entry updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      dead_q  <= '0;
      done_q  <= '0;
      issue_q <= '0;
      count_q <= '0;
      recv_q  <= '0;
      req_q   <= '0;
    end else begin
      for (int e = 0; e < IoLogEntries; e++) begin
        // an entry is dropped once the epoch holding its access has committed
        if (valid_q[e] && done_q[e] && view_i.commit && (count_q[e] < view_i.commit_count)) begin
          valid_q[e] <= 1'b0;
        end
        // a fence drops every entry, one still waiting for data keeps its tag until the data is in
        if (fenced_i && valid_q[e]) begin
          valid_q[e] <= 1'b0;
          dead_q[e]  <= !done_q[e];
        end
        if (dead_q[e] && done_q[e]) begin
          dead_q[e] <= 1'b0;
        end
      end

      if (ird_valid_o && ird_ready_i) begin
        issue_q[issue_idx] <= 1'b0;
      end

      if (ird_rsp_valid_i) begin
        recv_q[rsp_idx] <= recv_q[rsp_idx] + 1'b1;
        if (ird_rsp_i.last) begin
          done_q[rsp_idx] <= 1'b1;
        end
      end
      if (alloc_i) begin
        valid_q[free_idx] <= 1'b1;
        done_q[free_idx]  <= 1'b0;
        issue_q[free_idx] <= alloc_issue_i;
        count_q[free_idx] <= alloc_count_i;
        recv_q[free_idx]  <= '0;
        req_q[free_idx]   <= alloc_req_i;
      end

      // a local result fills its entry in the cycle the entry is taken
      if (put_i) begin
        done_q[put_idx_i] <= 1'b1;
      end
    end
  end

  // injection into the next row written for this pair
  logic  [BitPosW-1:0] inj_pos;
  logic  [BitPosW-1:0] inj_pos_next;
  code_t               inj_mask;
  logic                inj_hit;
  logic                inj_used_q;
  logic                inj_done_q;

  always_comb begin
    inj_pos = (inj_i.bit_pos >= BitPosW'(EccCodeW)) ? inj_i.bit_pos - BitPosW'(EccCodeW)
                                                   : inj_i.bit_pos;
    inj_pos_next = (inj_pos == BitPosW'(EccCodeW - 1)) ? '0 : inj_pos + 1'b1;
    for (int b = 0; b < EccCodeW; b++) begin
      inj_mask[b] = (inj_pos == BitPosW'(b)) || (inj_i.double_bit && (inj_pos_next == BitPosW'(b)));
    end
  end

  assign inj_hit = wr_en && inj_i.arm && (inj_i.target == InjIoLog) && (inj_i.pair == Pair) &&
                   !inj_used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_used_q <= 1'b0;
      inj_done_q <= 1'b0;
    end else begin
      inj_done_q <= inj_hit;
      if (inj_hit) begin
        inj_used_q <= 1'b1;
      end else if (!inj_i.arm) begin
        inj_used_q <= 1'b0;
      end
    end
  end

  assign inj_done_o = inj_done_q;

  // storage
  logic [Words-1:0][EccDataW-1:0] wr_words;
  code_t [Words-1:0] wr_codes;
  logic [RowW-1:0] wr_row_data;
  logic [RowW-1:0] rd_row_data;

  assign wr_words[0] = wr_data[EccDataW-1:0];
  assign wr_words[1] = wr_data[DataW-1:EccDataW];
  assign wr_words[2] = EccDataW'({wr_last, wr_resp});

  for (genvar w = 0; w < Words; w++) begin : g_enc
    eb_secded_enc u_enc (
        .data_i(wr_words[w]),
        .code_o(wr_codes[w])
    );
  end

  assign wr_row_data = {
    wr_codes[2], wr_codes[1], (inj_hit ? (wr_codes[0] ^ inj_mask) : wr_codes[0])
  };

  eb_ram_1r1w #(
      .Depth(Rows),
      .Width(RowW)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (wr_en),
      .waddr_i(wr_row),
      .wdata_i(wr_row_data),
      .re_i   (rd_i),
      .raddr_i(row_t'({rd_idx_i, rd_beat_i})),
      .rdata_o(rd_row_data)
  );

  // read check
  logic [Words-1:0][EccDataW-1:0] rd_words;
  logic [Words-1:0][EccSynW-1:0] rd_syn;
  logic [Words-1:0] rd_single;
  logic [Words-1:0] rd_double;
  logic rd_valid_q;
  row_t rd_row_q;

  for (genvar w = 0; w < Words; w++) begin : g_dec
    eb_secded_dec u_dec (
        .code_i    (rd_row_data[w*EccCodeW+:EccCodeW]),
        .data_o    (rd_words[w]),
        .syndrome_o(rd_syn[w]),
        .single_o  (rd_single[w]),
        .double_o  (rd_double[w])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_row_q   <= '0;
    end else begin
      rd_valid_q <= rd_i;
      if (rd_i) begin
        rd_row_q <= row_t'({rd_idx_i, rd_beat_i});
      end
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_data_o  = {rd_words[1], rd_words[0]};
  assign rd_resp_o  = axi_resp_e'(rd_words[2][RespW-1:0]);
  assign rd_fatal_o = rd_valid_q && (|rd_double);

  // ecc record, the uncorrectable word first
  err_evt_t err_d;
  err_evt_t err_q;

  always_comb begin
    logic found;
    found = 1'b0;
    err_d = '0;
    for (int w = 0; w < Words; w++) begin
      if (!found && rd_valid_q && rd_double[w]) begin
        found = 1'b1;
        err_d.syndrome = rd_syn[w];
      end
    end
    for (int w = 0; w < Words; w++) begin
      if (!found && rd_valid_q && rd_single[w]) begin
        found = 1'b1;
        err_d.syndrome = rd_syn[w];
        err_d.corrected = 1'b1;
      end
    end
    err_d.valid = found;
    err_d.kind  = found ? ErrIoLogEcc : ErrNone;
    err_d.pair  = Pair;
    err_d.addr  = addr_t'(rd_row_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= err_d;
    end
  end

  assign err_o = err_q;

  // verilator lint_off UNUSEDSIGNAL
  // the last flag and the upper bits of the response word are stored for the ecc only, and only
  // the commit event of the view is used
  logic [EccDataW-RespW-1:0] rd_meta_unused;
  logic unused;
  // verilator lint_on UNUSEDSIGNAL
  assign rd_meta_unused = rd_words[2][EccDataW-1:RespW];
  assign unused = ^{view_i, inj_i};

  `EB_ASSERT(AllocFree, alloc_i |-> free_any)
  `EB_ASSERT(RspForIssued,
             ird_rsp_valid_i |-> busy[rsp_idx] && !done_q[rsp_idx] && !issue_q[rsp_idx])
  `EB_ASSERT(OneWriteSource, !(ird_rsp_valid_i && put_i))
  `EB_ASSERT(PutWithAlloc, put_i |-> alloc_i && !alloc_issue_i && (put_idx_i == free_idx))
  `EB_ASSERT(ReadOfDone, rd_i |-> done_q[rd_idx_i])
  `EB_ASSERT(InjOnce, inj_done_o |=> !inj_done_o)

endmodule
