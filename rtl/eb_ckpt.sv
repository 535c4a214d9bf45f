`include "eb_assert.svh"

module eb_ckpt
  import eb_pkg::*;
(
    input logic clk_i,
    // the reset also disables the concurrent checks
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    // reset of the ready registers, released a cycle before rst_ni
    input logic early_rst_ni,

    // checkpoint words taken at the port in the last cycle, and all of them before discard
    input  logic       [NumCores-1:0] ckpt_valid_i,
    input  logic       [NumCores-1:0] ckpt_held_i,
    input  ckpt_word_t [NumCores-1:0] ckpt_data_i,
    output logic       [NumCores-1:0] ckpt_ready_o,
    output logic       [NumCores-1:0] free_o,
    output logic       [NumPairs-1:0] done_o,

    // epoch outcome
    input logic [NumPairs-1:0] commit_i,
    input logic [NumPairs-1:0] discard_i,

    // restore into both cores of a pair
    input  logic       [NumPairs-1:0] restore_start_i,
    input  logic       [NumPairs-1:0] restore_next_i,
    output logic       [NumCores-1:0] restore_valid_o,
    output ckpt_word_t [NumCores-1:0] restore_data_o,
    output logic       [NumPairs-1:0] restore_done_o,
    output logic       [NumPairs-1:0] restore_err_o,

    // ecc
    input  inj_cfg_t                inj_i,
    output logic                    inj_done_o,
    output err_evt_t [NumPairs-1:0] ecc_o
);

  localparam int unsigned RamDepth = 2 * CkptWords;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned CoreIdxW = (NumCores > 1) ? $clog2(NumCores) : 1;
  localparam int unsigned BitPosW = 7;

  typedef logic [RamAddrW-1:0] ram_addr_t;
  typedef logic [CkptIdxW-1:0] word_idx_t;
  typedef logic [EccCodeW-1:0] code_t;

  // state of the buffer that is not committed
  typedef enum logic [1:0] {
    SpareFree = 2'd0,
    SpareFill = 2'd1,
    SpareFull = 2'd2
  } spare_state_e;

  localparam word_idx_t LastIdx = word_idx_t'(CkptWords - 1);
  localparam ram_addr_t BufBase = ram_addr_t'(CkptWords);

  // injection mask
  logic  [BitPosW-1:0] inj_pos;
  logic  [BitPosW-1:0] inj_pos_next;
  code_t               inj_mask;
  logic                inj_armed;
  logic                inj_used_q;
  logic                inj_hit;
  logic                inj_done_q;

  always_comb begin
    inj_pos = (inj_i.bit_pos >= BitPosW'(EccCodeW)) ? inj_i.bit_pos - BitPosW'(EccCodeW)
                                                   : inj_i.bit_pos;
    inj_pos_next = (inj_pos == BitPosW'(EccCodeW - 1)) ? '0 : inj_pos + 1'b1;
    for (int b = 0; b < EccCodeW; b++) begin
      inj_mask[b] = (inj_pos == BitPosW'(b)) || (inj_i.double_bit && (inj_pos_next == BitPosW'(b)));
    end
  end

  assign inj_armed = inj_i.arm && (inj_i.target == InjCkpt) && !inj_used_q;

  // restore read side, per pair
  logic         [NumPairs-1:0] rd_busy_q;
  logic         [NumPairs-1:0] rd_busy_d;
  word_idx_t    [NumPairs-1:0] rd_idx_q;
  logic         [NumPairs-1:0] rd_issue;
  word_idx_t    [NumPairs-1:0] rd_idx;
  logic         [NumPairs-1:0] rd_valid_q;
  logic         [NumPairs-1:0] rd_last_q;
  word_idx_t    [NumPairs-1:0] rd_word_q;
  logic         [NumPairs-1:0] rd_uncorr;
  logic         [NumPairs-1:0] out_last_q;
  logic         [NumPairs-1:0] restore_done_q;
  logic         [NumPairs-1:0] restore_err_q;

  // per core
  logic         [NumCores-1:0] cur_q;
  spare_state_e [NumCores-1:0] spare_q;
  word_idx_t    [NumCores-1:0] wr_idx_q;
  logic         [NumCores-1:0] drop_q;
  logic         [NumCores-1:0] wr_valid_q;
  ram_addr_t    [NumCores-1:0] wr_addr_q;
  ckpt_word_t   [NumCores-1:0] wr_data_q;
  logic         [NumCores-1:0] accept;
  logic         [NumCores-1:0] inj_core;
  code_t        [NumCores-1:0] rd_code;
  ckpt_word_t   [NumCores-1:0] dec_data;
  logic         [ EccSynW-1:0] dec_syndrome    [NumCores];
  logic         [NumCores-1:0] dec_single;
  logic         [NumCores-1:0] dec_double;
  logic         [NumCores-1:0] restore_valid_q;
  ckpt_word_t   [NumCores-1:0] restore_data_q;

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    localparam int unsigned MainCore = 2 * p;
    localparam int unsigned ChkCore = 2 * p + 1;

    assign rd_issue[p] = restore_start_i[p] || rd_busy_q[p];
    assign rd_busy_d[p] = rd_issue[p] && !rd_uncorr[p] && (rd_idx[p] != LastIdx);
    assign rd_idx[p] = restore_start_i[p] ? '0 : rd_idx_q[p];
    assign rd_uncorr[p] = rd_valid_q[p] && (dec_double[MainCore] || dec_double[ChkCore]);

    // read sequencer
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_busy_q[p]  <= 1'b0;
        rd_idx_q[p]   <= '0;
        rd_valid_q[p] <= 1'b0;
        rd_last_q[p]  <= 1'b0;
        rd_word_q[p]  <= '0;
      end else begin
        // an uncorrectable word ends the stream and kills the word behind it
        rd_valid_q[p] <= rd_issue[p] && !rd_uncorr[p];
        rd_last_q[p]  <= rd_idx[p] == LastIdx;
        rd_word_q[p]  <= rd_idx[p];
        if (rd_uncorr[p]) begin
          rd_busy_q[p] <= 1'b0;
          rd_idx_q[p]  <= '0;
        end else if (rd_issue[p]) begin
          rd_busy_q[p] <= rd_idx[p] != LastIdx;
          rd_idx_q[p]  <= (rd_idx[p] == LastIdx) ? '0 : rd_idx[p] + 1'b1;
        end
      end
    end

    // output stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_last_q[p] <= 1'b0;
        restore_done_q[p] <= 1'b0;
        restore_err_q[p] <= 1'b0;
      end else begin
        out_last_q[p] <= rd_valid_q[p] && rd_last_q[p] && !rd_uncorr[p];
        restore_done_q[p] <= out_last_q[p];
        restore_err_q[p] <= rd_uncorr[p];
      end
    end

    assign done_o[p] = (spare_q[MainCore] == SpareFull) && (spare_q[ChkCore] == SpareFull);
    assign restore_done_o[p] = restore_done_q[p];
    assign restore_err_o[p] = restore_err_q[p];

    `EB_ASSERT(CommitNeedsDone, commit_i[p] |-> done_o[p])
    `EB_ASSERT(RestoreNotBusy, restore_start_i[p] |-> !rd_busy_q[p])
    `EB_ASSERT(RestoreDoneAfterLast, restore_done_o[p] |-> $past(restore_valid_o[MainCore]))
    `EB_ASSERT(NoErrAndDone, !(restore_err_o[p] && restore_done_o[p]))
  end

  for (genvar c = 0; c < NumCores; c++) begin : g_core
    localparam int unsigned P = c / 2;

    logic      spare_buf;
    ram_addr_t wr_addr;
    ram_addr_t rd_addr;
    logic      ram_req;
    ram_addr_t ram_addr;
    code_t     wr_code;
    code_t     enc_code;

    assign spare_buf = !cur_q[c];
    assign wr_addr   = (spare_buf ? BufBase : '0) + ram_addr_t'(wr_idx_q[c]);
    assign rd_addr   = (cur_q[c] ? BufBase : '0) + ram_addr_t'(rd_idx[P]);

    // writes stop while restoring, and a discarded stream is swallowed until the core lets go
    logic         ready_q;
    logic         drop_d;
    spare_state_e spare_d;
    word_idx_t    wr_idx_d;
    logic         room_d;

    assign ckpt_ready_o[c] = ready_q;
    assign accept[c] = ckpt_valid_i[c] && !drop_q[c] && !discard_i[P];
    assign free_o[c] = (spare_q[c] == SpareFree) && !drop_q[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cur_q[c] <= 1'b0;
        spare_q[c] <= SpareFree;
        wr_idx_q[c] <= '0;
        drop_q[c] <= 1'b0;
        wr_valid_q[c] <= 1'b0;
        wr_addr_q[c] <= '0;
      end else begin
        wr_valid_q[c] <= accept[c];
        if (accept[c]) begin
          wr_addr_q[c] <= wr_addr;
        end

        if (commit_i[P]) begin
          cur_q[c] <= !cur_q[c];
        end

        spare_q[c]  <= spare_d;
        drop_q[c]   <= drop_d;
        wr_idx_q[c] <= wr_idx_d;
      end
    end

    always_comb begin
      wr_idx_d = wr_idx_q[c];
      if (restore_start_i[P] || discard_i[P] || commit_i[P]) begin
        wr_idx_d = '0;
      end else if (accept[c]) begin
        wr_idx_d = (wr_idx_q[c] == LastIdx) ? '0 : wr_idx_q[c] + 1'b1;
      end
    end

    always_comb begin
      spare_d = spare_q[c];
      drop_d  = drop_q[c];
      if (restore_start_i[P]) begin
        spare_d = SpareFree;
        drop_d  = 1'b0;
      end else if (discard_i[P]) begin
        spare_d = SpareFree;
        drop_d  = 1'b1;
      end else if (commit_i[P]) begin
        spare_d = SpareFree;
      end else if (accept[c]) begin
        spare_d = (wr_idx_q[c] == LastIdx) ? SpareFull : SpareFill;
      end else if (drop_q[c] && !ckpt_held_i[c]) begin
        drop_d = 1'b0;
      end
    end

    // a word taken at the port under this cycle's ready arrives next cycle, so it is counted
    // before the ready of the next cycle is formed
    assign room_d = (spare_d != SpareFull)
        && !(ready_q && (spare_d == SpareFill) && (wr_idx_d == LastIdx));

    // ready leaves from a register, formed from the next cycle's state
    always_ff @(posedge clk_i or negedge early_rst_ni) begin
      if (!early_rst_ni) begin
        ready_q <= 1'b0;
      end else begin
        ready_q <= drop_d || (room_d && !restore_next_i[P] && !rd_busy_d[P]);
      end
    end

    `EB_ASSERT(NoWordWhenFull, accept[c] |-> spare_q[c] != SpareFull)

    // write data carries no reset
    always_ff @(posedge clk_i) begin
      if (accept[c]) begin
        wr_data_q[c] <= ckpt_data_i[c];
      end
    end

    eb_secded_enc u_enc (
        .data_i(wr_data_q[c]),
        .code_o(enc_code)
    );

    assign inj_core[c] = inj_armed && wr_valid_q[c]
        && (inj_i.pair == pair_t'(P)) && (inj_i.core == 1'(c % 2));
    assign wr_code = inj_core[c] ? (enc_code ^ inj_mask) : enc_code;

    assign ram_req = wr_valid_q[c] || rd_issue[P];
    assign ram_addr = rd_issue[P] ? rd_addr : wr_addr_q[c];

    eb_ram_1rw #(
        .Depth(RamDepth),
        .Width(EccCodeW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req),
        .we_i   (wr_valid_q[c]),
        .addr_i (ram_addr),
        .wdata_i(wr_code),
        .rdata_o(rd_code[c])
    );

    eb_secded_dec u_dec (
        .code_i    (rd_code[c]),
        .data_o    (dec_data[c]),
        .syndrome_o(dec_syndrome[c]),
        .single_o  (dec_single[c]),
        .double_o  (dec_double[c])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        restore_valid_q[c] <= 1'b0;
      end else begin
        restore_valid_q[c] <= rd_valid_q[P] && !rd_uncorr[P];
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_valid_q[P]) begin
        restore_data_q[c] <= dec_data[c];
      end
    end

    assign restore_valid_o[c] = restore_valid_q[c];
    assign restore_data_o[c]  = restore_data_q[c];

    `EB_ASSERT(NoWriteDuringRestore, !(wr_valid_q[c] && rd_issue[P]))
    `EB_ASSERT(ReadyLowWhenFull, (spare_q[c] == SpareFull && !drop_q[c]) |-> !ckpt_ready_o[c])
    `EB_ASSERT(ValidWithinHeld, ckpt_valid_i[c] |-> ckpt_held_i[c])
    `EB_ASSERT(ReadyKnown, !$isunknown(ckpt_ready_o[c]))
  end

  // injection bookkeeping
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

  assign inj_hit = |inj_core;
  assign inj_done_o = inj_done_q;

  // ecc report per pair, uncorrectable first, then the main core, with the further errors counted
  // the decoder flags are registered first, so the report is built in the cycle after the word
  // left the ram, where it is due, and not behind the ram read
  logic      [NumCores-1:0] ecc_double_q;
  logic      [NumCores-1:0] ecc_single_q;
  logic      [ EccSynW-1:0] ecc_syndrome_q[NumCores];
  word_idx_t [NumPairs-1:0] ecc_word_q;
  err_evt_t  [NumPairs-1:0] ecc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_double_q <= '0;
      ecc_single_q <= '0;
    end else begin
      for (int c = 0; c < NumCores; c++) begin
        ecc_double_q[c] <= rd_valid_q[c/2] && dec_double[c];
        ecc_single_q[c] <= rd_valid_q[c/2] && dec_single[c];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumCores; c++) begin
      ecc_syndrome_q[c] <= dec_syndrome[c];
    end
    for (int p = 0; p < NumPairs; p++) begin
      ecc_word_q[p] <= rd_word_q[p];
    end
  end

  for (genvar p = 0; p < NumPairs; p++) begin : g_ecc
    localparam int unsigned MainCore = 2 * p;
    localparam int unsigned ChkCore = 2 * p + 1;

    logic main_err;
    logic chk_err;
    logic main_first;

    assign main_err = ecc_double_q[MainCore] || ecc_single_q[MainCore];
    assign chk_err = ecc_double_q[ChkCore] || ecc_single_q[ChkCore];
    assign main_first = ecc_double_q[MainCore] || (ecc_single_q[MainCore] && !ecc_double_q[ChkCore]);

    always_comb begin
      ecc[p] = '0;
      ecc[p].valid = main_err || chk_err;
      ecc[p].kind = ecc[p].valid ? ErrCkptEcc : ErrNone;
      ecc[p].pair = pair_t'(p);
      if (main_first) begin
        ecc[p].addr = addr_t'({CoreIdxW'(MainCore), ecc_word_q[p]});
        ecc[p].syndrome = ecc_syndrome_q[MainCore];
        ecc[p].corrected = !ecc_double_q[MainCore];
        ecc[p].corr_extra = ErrCntW'(ecc_single_q[ChkCore]);
      end else if (chk_err) begin
        ecc[p].addr = addr_t'({CoreIdxW'(ChkCore), ecc_word_q[p]});
        ecc[p].syndrome = ecc_syndrome_q[ChkCore];
        ecc[p].corrected = !ecc_double_q[ChkCore];
        ecc[p].corr_extra = ErrCntW'(ecc_single_q[MainCore]);
      end
      ecc[p].multi = main_err && chk_err;
    end

    `EB_ASSERT(EccKnown, !$isunknown(ecc_o[p].valid))
    `EB_ASSERT(EccAfterRead, ecc_o[p].valid |-> $past(rd_valid_q[p]))
  end

  assign ecc_o = ecc;

  `EB_ASSERT(InjOnce, inj_done_o |=> !inj_done_o)

endmodule
