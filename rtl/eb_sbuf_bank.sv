`include "eb_assert.svh"

module eb_sbuf_bank
  import eb_pkg::*;
  import eb_sbuf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // flush queue heads that target this way
    input  logic    [NumPairs-1:0] flush_req_i,
    input  gather_t [NumPairs-1:0] flush_ent_i,
    output logic    [NumPairs-1:0] flush_pop_o,
    output logic    [NumPairs-1:0] flush_busy_o,
    // A discard arrives a cycle after the port, so a flush of the pair may still be written in
    // the port cycle. It writes a line that is freed next and is written whole before any read.
    input  logic    [NumPairs-1:0] discard_i,

    // line reads
    input  logic drain_req_i,
    input  set_t drain_set_i,
    output logic drain_gnt_o,
    input  logic fwd_req_i,
    input  set_t fwd_set_i,
    input  tag_t fwd_tag_i,
    output logic fwd_gnt_o,

    // error injection on the write of this cycle
    output logic             write_o,
    input  logic [BankW-1:0] inj_flip_i,
    output bank_wr_t         bank_wr_o,

    output bank_rd_t rd_o
);

  typedef struct packed {
    logic      valid;
    bank_src_e src;
    logic      rmw;
    pair_t     pair;
    set_t      set;
    tag_t      tag;
  } op_t;

  typedef struct packed {
    logic       valid;
    pair_t      pair;
    set_t       set;
    line_img_t  img;
    line_meta_t meta;
  } wb_t;

  op_t op_q;
  op_t op_d;
  wb_t wb_q;
  wb_t wb_d;

  logic [2:0] class_ptr_q;
  logic [2:0] class_ptr_d;
  pair_t pair_ptr_q;
  pair_t pair_ptr_d;

  logic drain_ok;
  logic fwd_ok;
  logic [NumPairs-1:0] flush_ok;
  logic flush_any;
  pair_t flush_pair;
  logic flush_gnt;

  logic ram_req;
  logic ram_we;
  set_t ram_addr;
  line_img_t ram_img;
  line_meta_t ram_meta;
  logic [BankW-1:0] ram_wdata;
  logic [BankW-1:0] ram_rdata;

  logic rmw_pending;
  assign rmw_pending = op_q.valid && op_q.rmw;

  // Entries of the granted and the merging pair. Both take their line image from one mux of
  // the queue heads, so no plain write is granted while a read-modify-write merges.
  set_t flush_set;
  tag_t flush_tag;
  logic flush_rmw;
  line_img_t flush_img;
  line_meta_t flush_meta;
  line_meta_t merge_meta;
  pair_t img_pair;
  logic wb_discard;
  logic op_discard;
  assign img_pair = rmw_pending ? op_q.pair : flush_pair;
  always_comb begin
    flush_set = '0;
    flush_tag = '0;
    flush_rmw = 1'b0;
    flush_img = '0;
    flush_meta = '0;
    merge_meta = '0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == flush_pair) begin
        flush_set = flush_ent_i[p].set;
        flush_tag = flush_ent_i[p].tag;
        flush_rmw = flush_ent_i[p].rmw;
        flush_meta = '{
            tag: flush_ent_i[p].tag,
            first: flush_ent_i[p].first,
            last: flush_ent_i[p].last
        };
      end
      if (pair_t'(p) == img_pair) flush_img = flush_ent_i[p].img;
      if (pair_t'(p) == op_q.pair) begin
        merge_meta = '{
            tag: flush_ent_i[p].tag,
            first: flush_ent_i[p].first,
            last: flush_ent_i[p].last
        };
      end
    end
  end
  assign wb_discard = pair_bit(discard_i, wb_q.pair);
  assign op_discard = pair_bit(discard_i, op_q.pair);

  function automatic logic set_blocked(set_t set, logic pending, set_t pending_set);
    return pending && (pending_set == set);
  endfunction

  // requests
  assign drain_ok = drain_req_i && !set_blocked(drain_set_i, rmw_pending, op_q.set);
  assign fwd_ok   = fwd_req_i && !set_blocked(fwd_set_i, rmw_pending, op_q.set);

  // a discard empties the flush queue in the same cycle, so its head gets no grant and no later pop
  for (genvar p = 0; p < NumPairs; p++) begin : g_busy
    assign flush_busy_o[p] = (rmw_pending && (op_q.pair == pair_t'(p))) ||
                             (wb_q.valid && (wb_q.pair == pair_t'(p)));
    assign flush_ok[p] = flush_req_i[p] && !discard_i[p] && !flush_busy_o[p] && !set_blocked(
        flush_ent_i[p].set, rmw_pending, op_q.set
    ) && !(rmw_pending && !flush_ent_i[p].rmw);
  end

  // round robin over pairs
  assign flush_any  = |flush_ok;
  assign flush_pair = rr_pair(flush_ok, pair_ptr_q);

  // round robin over drain, fwd and flush, write-back first
  always_comb begin
    logic [2:0] reqs;
    logic [2:0] gnt;
    reqs = {flush_any, fwd_ok, drain_ok};
    gnt  = '0;
    if (!wb_q.valid) begin
      for (int k = 2; k >= 0; k--) begin
        for (int c = 0; c < 3; c++) begin
          if (class_ptr_q[c] && reqs[(c+k)%3]) gnt = 3'(1 << ((c + k) % 3));
        end
      end
    end
    drain_gnt_o = gnt[0];
    fwd_gnt_o   = gnt[1];
    flush_gnt   = gnt[2];
    class_ptr_d = class_ptr_q;
    if (gnt != '0) class_ptr_d = {gnt[1:0], gnt[2]};
    pair_ptr_d = pair_ptr_q;
    if (flush_gnt) pair_ptr_d = next_pair(flush_pair);
  end

  // port use
  always_comb begin
    op_d = '0;
    flush_pop_o = '0;
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_img = wb_q.img;
    ram_meta = wb_q.meta;
    if (wb_q.valid) begin
      ram_req  = !wb_discard;
      ram_we   = 1'b1;
      ram_addr = wb_q.set;
      for (int p = 0; p < NumPairs; p++) begin
        if (wb_q.pair == pair_t'(p)) flush_pop_o[p] = !wb_discard;
      end
    end else if (drain_gnt_o) begin
      ram_req = 1'b1;
      ram_addr = drain_set_i;
      op_d = '{
          valid: 1'b1,
          src: SrcDrain,
          rmw: 1'b0,
          pair: '0,
          set: drain_set_i,
          tag: '0
      };
    end else if (fwd_gnt_o) begin
      ram_req = 1'b1;
      ram_addr = fwd_set_i;
      op_d = '{valid: 1'b1, src: SrcFwd, rmw: 1'b0, pair: '0, set: fwd_set_i, tag: fwd_tag_i};
    end else if (flush_gnt) begin
      ram_req  = 1'b1;
      ram_addr = flush_set;
      if (flush_rmw) begin
        op_d = '{
            valid: 1'b1,
            src: SrcFlush,
            rmw: 1'b1,
            pair: flush_pair,
            set: flush_set,
            tag: flush_tag
        };
      end else begin
        ram_we   = 1'b1;
        ram_img  = flush_img;
        ram_meta = flush_meta;
        for (int p = 0; p < NumPairs; p++) begin
          if (flush_pair == pair_t'(p)) flush_pop_o[p] = 1'b1;
        end
      end
    end
  end
  assign write_o = ram_req && ram_we;
  assign bank_wr_o = '{
          valid: ram_req && ram_we,
          set: ram_addr,
          first: ram_meta.first,
          last: ram_meta.last
      };

  // check bits
  for (genvar i = 0; i < WordsPerLine; i++) begin : g_enc
    logic [EccDataW-1:0] word;
    logic [EccCodeW-1:0] code;
    if (i < MaskWord) begin : g_data
      assign word = ram_img.data[i*EccDataW+:EccDataW];
    end else if (i == MaskWord) begin : g_mask
      assign word = ram_img.mask;
    end else begin : g_meta
      assign word = EccDataW'(ram_meta);
    end
    eb_secded_enc u_enc (
        .data_i(word),
        .code_o(code)
    );
    assign ram_wdata[i*EccCodeW+:EccCodeW] = code ^ inj_flip_i[i*EccCodeW+:EccCodeW];
  end

  eb_ram_1rw #(
      .Depth(NumSets),
      .Width(BankW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // read data, corrected
  line_img_t rd_img;
  line_meta_t rd_meta;
  logic [WordsPerLine-1:0] word_single;
  logic [WordsPerLine-1:0] word_double;
  logic [WordsPerLine-1:0][EccSynW-1:0] word_syndrome;

  for (genvar i = 0; i < WordsPerLine; i++) begin : g_dec
    logic [EccDataW-1:0] word;
    eb_secded_dec u_dec (
        .code_i    (ram_rdata[i*EccCodeW+:EccCodeW]),
        .data_o    (word),
        .syndrome_o(word_syndrome[i]),
        .single_o  (word_single[i]),
        .double_o  (word_double[i])
    );
    if (i < MaskWord) begin : g_data
      assign rd_img.data[i*EccDataW+:EccDataW] = word;
    end else if (i == MaskWord) begin : g_mask
      assign rd_img.mask = word;
    end else begin : g_meta
      // verilator lint_off UNUSEDSIGNAL
      logic [EccDataW-1:0] meta_word;
      // verilator lint_on UNUSEDSIGNAL
      assign meta_word = word;
      assign rd_meta = meta_word[$bits(line_meta_t)-1:0];
    end
  end

  logic [WordCntW-1:0] corr_cnt;
  logic [WordCntW-1:0] err_cnt;

  eb_popcount #(
      .Width(WordsPerLine)
  ) u_corr_cnt (
      .vec_i  (word_single),
      .count_o(corr_cnt)
  );

  eb_popcount #(
      .Width(WordsPerLine)
  ) u_err_cnt (
      .vec_i  (word_single | word_double),
      .count_o(err_cnt)
  );

  always_comb begin
    rd_o = '0;
    rd_o.valid = op_q.valid;
    rd_o.src = op_q.src;
    rd_o.pair = op_q.pair;
    rd_o.set = op_q.set;
    rd_o.tag = op_q.tag;
    rd_o.img = rd_img;
    rd_o.meta = rd_meta;
    for (int i = WordsPerLine - 1; i >= 0; i--) begin
      if (word_single[i] && !rd_o.ecc.uncorr) begin
        rd_o.ecc.corr = 1'b1;
        rd_o.ecc.word = WordIdxW'(i);
        rd_o.ecc.syndrome = word_syndrome[i];
      end
    end
    for (int i = WordsPerLine - 1; i >= 0; i--) begin
      if (word_double[i]) begin
        rd_o.ecc.corr = 1'b0;
        rd_o.ecc.uncorr = 1'b1;
        rd_o.ecc.word = WordIdxW'(i);
        rd_o.ecc.syndrome = word_syndrome[i];
      end
    end
    rd_o.ecc.corr_cnt = corr_cnt;
    rd_o.ecc.err_cnt = err_cnt;
    rd_o.ecc.uncorr_words = word_double;
    if (!op_q.valid) rd_o.ecc = '0;
  end

  // merge the flush entry over the stored line
  always_comb begin
    line_img_t ent;
    ent = flush_img;
    wb_d = '0;
    wb_d.pair = op_q.pair;
    wb_d.set = op_q.set;
    for (int b = 0; b < LineBytes; b++) begin
      wb_d.img.data[b*8+:8] = ent.mask[b] ? ent.data[b*8+:8] : rd_img.data[b*8+:8];
    end
    wb_d.img.mask = ent.mask | rd_img.mask;
    wb_d.meta.tag = merge_meta.tag;
    wb_d.meta.first = (rd_meta.first < merge_meta.first) ? rd_meta.first : merge_meta.first;
    wb_d.meta.last = (rd_meta.last > merge_meta.last) ? rd_meta.last : merge_meta.last;
    wb_d.valid = op_q.valid && (op_q.src == SrcFlush) && !op_discard;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q <= '0;
      wb_q <= '0;
      class_ptr_q <= 3'b001;
      pair_ptr_q <= '0;
    end else begin
      op_q <= op_d;
      wb_q <= wb_d;
      class_ptr_q <= class_ptr_d;
      pair_ptr_q <= pair_ptr_d;
    end
  end

  `EB_ASSERT(OneGrant, $onehot0({drain_gnt_o, fwd_gnt_o, flush_gnt}))
  `EB_ASSERT(NoGrantOnWriteBack, wb_q.valid |-> !(drain_gnt_o || fwd_gnt_o || flush_gnt))
  `EB_ASSERT(ClassPtrOneHot, $onehot(class_ptr_q))
  `EB_ASSERT(NoFlushOnDiscard, flush_gnt |-> !pair_bit(discard_i, flush_pair))
  `EB_ASSERT(NoPlainWriteOnMerge, flush_gnt && rmw_pending |-> flush_rmw)

endmodule
