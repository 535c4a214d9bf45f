`include "eb_assert.svh"

module eb_sbuf_ecc
  import eb_pkg::*;
  import eb_sbuf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // error injection into the next bank or tag write
    input  inj_cfg_t                           inj_i,
    input  logic      [NumWays-1:0]            bank_write_i,
    input  logic                               tag_wr_valid_i,
    input  way_t                               tag_wr_way_i,
    output logic      [NumWays-1:0][BankW-1:0] inj_flip_o,
    output tag_code_t [NumWays-1:0]            wr_tag_flip_o,
    output tag_code_t [NumWays-1:0]            fwd_tag_flip_o,
    output logic                               inj_done_o,

    // reads of the banks and tag RAMs
    input bank_rd_t  [NumWays-1:0] bank_rd_i,
    input pair_t                   drain_pair_i,
    input way_mask_t               fwd_settled_i,
    input pair_t     [NumWays-1:0] fwd_owner_i,
    input tag_err_t                lk_tag_err_i,
    input tag_err_t                fwd_tag_err_i,
    input tag_err_t                lk_wb_err_i,
    input tag_err_t                fwd_wb_err_i,

    output err_evt_t                ecc_o,
    output logic     [NumPairs-1:0] ecc_uncorr_o,
    output logic     [NumPairs-1:0] ecc_fatal_o
);

  // error injection into the next bank or tag write
  logic inj_taken_q;
  logic inj_armed;
  logic tag_inj_armed;
  logic [BankW-1:0] inj_pattern;
  tag_code_t tag_pattern;

  assign inj_armed = inj_i.arm && (inj_i.target == InjSbuf) && !inj_taken_q;
  assign tag_inj_armed = inj_i.arm && (inj_i.target inside {InjTagWr, InjTagFwd}) && !inj_taken_q;

  // one buffer serves every pair and core, so those fields of the injection are not used
  // verilator lint_off UNUSEDSIGNAL
  logic inj_unused;
  assign inj_unused = ^{inj_i.pair, inj_i.core};
  // verilator lint_on UNUSEDSIGNAL

  logic inj_placed;

  // a tag word has 34 bits, so the bit position is taken modulo 34
  always_comb begin
    logic [6:0] pos;
    pos = inj_i.bit_pos;
    for (int k = 0; k < 3; k++) begin
      if (pos >= 7'(TagCodeW)) pos = pos - 7'(TagCodeW);
    end
    tag_pattern = '0;
    tag_pattern[TagBitW'(pos)] = 1'b1;
    if (inj_i.double_bit) begin
      tag_pattern[(pos==7'(TagCodeW-1))?TagBitW'(0) : TagBitW'(pos+1'b1)] = 1'b1;
    end
  end

  always_comb begin
    logic placed;
    inj_pattern = '0;
    inj_pattern[$clog2(BankW)'(inj_i.bit_pos)] = 1'b1;
    if (inj_i.double_bit) inj_pattern[$clog2(BankW)'(inj_i.bit_pos)+1'b1] = 1'b1;
    inj_flip_o = '0;
    wr_tag_flip_o = '0;
    fwd_tag_flip_o = '0;
    placed = 1'b0;
    for (int b = 0; b < NumWays; b++) begin
      if (inj_armed && bank_write_i[b] && !placed) begin
        inj_flip_o[b] = inj_pattern;
        placed = 1'b1;
      end
    end
    if (tag_inj_armed && tag_wr_valid_i) begin
      if (inj_i.target == InjTagWr) wr_tag_flip_o[tag_wr_way_i] = tag_pattern;
      else fwd_tag_flip_o[tag_wr_way_i] = tag_pattern;
      placed = 1'b1;
    end
    inj_placed = placed;
  end

  // done leaves from a register, so the arm is seen for one more cycle and taken_q blocks it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_taken_q <= 1'b0;
      inj_done_o  <= 1'b0;
    end else begin
      inj_done_o <= inj_placed;
      if (inj_placed) inj_taken_q <= 1'b1;
      else if (!inj_i.arm && !inj_done_o) inj_taken_q <= 1'b0;
    end
  end

  // ecc reports: fatal, then uncorrected, then corrected, lowest bank first
  localparam int unsigned ErrSumW = $clog2(NumWays * WordsPerLine + 1);

  // byte address of each bank's word, where the mask word names the first byte of the next line
  // and the meta word its byte 8
  addr_t [NumWays-1:0] word_addr;
  for (genvar b = 0; b < NumWays; b++) begin : g_word_addr
    line_addr_t line;
    line_addr_t line_next;
    tag_t tag;
    assign tag = (bank_rd_i[b].src == SrcDrain) ? bank_rd_i[b].meta.tag : bank_rd_i[b].tag;
    assign line = {tag, bank_rd_i[b].set};
    assign line_next = line + 1'b1;
    always_comb begin
      if (bank_rd_i[b].ecc.word == WordIdxW'(MaskWord)) word_addr[b] = {line_next, LineOffW'(0)};
      else if (bank_rd_i[b].ecc.word == WordIdxW'(MetaWord))
        word_addr[b] = {line_next, LineOffW'(8)};
      else word_addr[b] = {line, LineOffW'({bank_rd_i[b].ecc.word, 3'b000})};
    end
  end

  err_evt_t ecc_d;
  logic [NumPairs-1:0] ecc_uncorr_d;
  logic [NumPairs-1:0] ecc_fatal_d;

  always_comb begin
    logic [1:0] best;
    logic [ErrSumW-1:0] corr_sum;
    logic [ErrSumW-1:0] err_sum;
    logic [ErrSumW-1:0] extra;
    logic [ErrCntW-1:0] extra_all;
    logic [ErrCntW-1:0] extra_less;
    logic any_uncorr;
    ecc_d = '0;
    ecc_uncorr_d = '0;
    ecc_fatal_d = '0;
    best = '0;
    corr_sum = '0;
    err_sum = '0;
    for (int b = NumWays - 1; b >= 0; b--) begin
      logic [1:0] rank;
      logic settled;
      pair_t owner;
      unique case (bank_rd_i[b].src)
        SrcDrain: begin
          settled = 1'b1;
          owner   = drain_pair_i;
        end
        SrcFwd: begin
          settled = fwd_settled_i[b];
          owner   = fwd_owner_i[b];
        end
        default: begin
          settled = 1'b0;
          owner   = bank_rd_i[b].pair;
        end
      endcase
      rank = '0;
      if (bank_rd_i[b].valid && bank_rd_i[b].ecc.uncorr) rank = settled ? 2'd3 : 2'd2;
      else if (bank_rd_i[b].valid && bank_rd_i[b].ecc.corr) rank = 2'd1;
      if (bank_rd_i[b].valid) begin
        corr_sum = corr_sum + ErrSumW'(bank_rd_i[b].ecc.corr_cnt);
        err_sum  = err_sum + ErrSumW'(bank_rd_i[b].ecc.err_cnt);
      end
      for (int p = 0; p < NumPairs; p++) begin
        if (owner == pair_t'(p)) begin
          if (rank == 2'd2) ecc_uncorr_d[p] = 1'b1;
          if (rank == 2'd3) ecc_fatal_d[p] = 1'b1;
        end
      end

      // banks are visited from the top, so the lowest of equal rank stays
      if ((rank != 2'd0) && (rank >= best)) begin
        best = rank;
        ecc_d.valid = 1'b1;
        ecc_d.corrected = rank == 2'd1;
        ecc_d.kind = (rank == 2'd2) ? ErrMmData : ErrSbufEcc;
        ecc_d.pair = owner;
        ecc_d.addr = word_addr[b];
        ecc_d.syndrome = bank_rd_i[b].ecc.syndrome;
      end
    end

    // tag errors rank after a bank error of the same severity, a read's before a write-back's
    for (int t = 0; t < 4; t++) begin
      tag_err_t err;
      logic [1:0] rank;
      unique case (t)
        0: err = lk_tag_err_i;
        1: err = fwd_tag_err_i;
        2: err = lk_wb_err_i;
        default: err = fwd_wb_err_i;
      endcase
      rank = !err.valid ? 2'd0 : err.corrected ? 2'd1 : err.fatal ? 2'd3 : 2'd2;
      ecc_uncorr_d = ecc_uncorr_d | err.uncorr;
      ecc_fatal_d = ecc_fatal_d | err.fatal_pairs;
      if (err.valid && err.corrected) begin
        err_sum  = err_sum + ErrSumW'(err.corr_cnt);
        corr_sum = corr_sum + ErrSumW'(err.corr_cnt);
      end else if (err.valid) begin
        err_sum = err_sum + (err.multi ? ErrSumW'(2) : ErrSumW'(1));
      end
      if (rank > best) begin
        best = rank;
        ecc_d.valid = 1'b1;
        ecc_d.corrected = err.corrected;
        ecc_d.kind = (rank == 2'd2) ? ErrMmData : ErrSbufEcc;
        ecc_d.pair = err.pair;
        ecc_d.addr = {err.line, LineOffW'(0)};
        ecc_d.syndrome = err.syndrome;
      end
    end

    // further corrected words, saturating; both counts are formed before the severity is known
    any_uncorr = (lk_tag_err_i.valid && !lk_tag_err_i.corrected) ||
                 (fwd_tag_err_i.valid && !fwd_tag_err_i.corrected);
    for (int b = 0; b < NumWays; b++) begin
      if (bank_rd_i[b].valid && bank_rd_i[b].ecc.uncorr) any_uncorr = 1'b1;
    end
    extra = corr_sum - 1'b1;
    extra_all = (corr_sum > ErrSumW'({ErrCntW{1'b1}})) ? '1 : ErrCntW'(corr_sum);
    extra_less = (extra > ErrSumW'({ErrCntW{1'b1}})) ? '1 : ErrCntW'(extra);
    ecc_d.multi = err_sum > ErrSumW'(1);
    ecc_d.corr_extra = (any_uncorr || (corr_sum == '0)) ? extra_all : extra_less;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_o <= '0;
      ecc_uncorr_o <= '0;
      ecc_fatal_o <= '0;
    end else begin
      ecc_o <= ecc_d;
      ecc_uncorr_o <= ecc_uncorr_d;
      ecc_fatal_o <= ecc_fatal_d;
    end
  end

endmodule
