package eb_sbuf_pkg;

  import eb_pkg::*;

  // line states
  typedef enum logic [2:0] {
    LnFree      = 3'd0,
    LnOpen      = 3'd1,
    LnCommitted = 3'd2,
    LnDrain     = 3'd3,
    LnReleased  = 3'd4,
    LnFreeing   = 3'd5
  } line_state_e;

  // sizes
  localparam int unsigned NumBatches = 8;
  localparam int unsigned BatchW = $clog2(NumBatches);
  localparam int unsigned FlushDepth = 2;
  localparam int unsigned CandDepth = 4;
  localparam int unsigned NumPins = 2 ** MgrTrkW;
  // data words, then the byte mask, then the tag and written span
  localparam int unsigned WordsPerLine = LineW / EccDataW + 2;
  localparam int unsigned MaskWord = LineW / EccDataW;
  localparam int unsigned MetaWord = LineW / EccDataW + 1;
  // a tag is a shortened code word: its data bits and the eight check bits
  localparam int unsigned TagCodeW = TagW + EccSynW;
  localparam int unsigned TagBitW = $clog2(TagCodeW);
  localparam int unsigned WordIdxW = $clog2(WordsPerLine);
  localparam int unsigned WordCntW = $clog2(WordsPerLine + 1);
  localparam int unsigned BankW = WordsPerLine * EccCodeW;
  // every value of pair_t, so that a vector read by a pair number has no missing entry
  localparam int unsigned PairSlots = 2 ** PairW;

  typedef logic [NumWays-1:0] way_mask_t;
  typedef logic [BatchW-1:0] batch_t;

  // A pair has at most two uncommitted epochs, and they are consecutive, so an open line keeps
  // only the low bit of its epoch number.
  typedef struct packed {
    line_state_e state;
    pair_t       owner;
    logic        parity;
    batch_t      batch;
    logic        front;
    logic        written;
  } line_reg_t;

  // a line as its readers see it; older is formed from the same-tag links of its set
  typedef struct packed {
    line_state_e state;
    pair_t       owner;
    logic        parity;
    way_mask_t   older;
    batch_t      batch;
    logic        front;
    logic        written;
  } line_t;

  // Same-tag links and commit order of a set, one bit for each pair of ways a < b. Links are
  // symmetric, and of two committed copies one is the older, so each pair needs one bit of each.
  typedef struct packed {
    logic [NumWays-1:0][NumWays-1:0] same;
    logic [NumWays-1:0][NumWays-1:0] first;
  } set_links_t;

  typedef logic [TagCodeW-1:0] tag_code_t;

  // tag write at allocation, into both tag RAMs
  typedef struct packed {
    logic valid;
    set_t set;
    way_t way;
    tag_t tag;
  } tag_wr_t;

  // one way's tag as a read port returns it
  typedef struct packed {
    tag_t               tag;
    logic               corr;
    logic               uncorr;
    logic [EccSynW-1:0] syndrome;
  } tag_rd_t;

  // tag error of a read port (uncorrectable ways) or of a write-back (corrected ways), the lowest
  // way in front
  typedef struct packed {
    logic                valid;
    logic                corrected;
    logic                fatal;
    pair_t               pair;
    line_addr_t          line;
    logic [EccSynW-1:0]  syndrome;
    logic                multi;
    logic [WayW:0]       corr_cnt;
    logic [NumPairs-1:0] uncorr;
    logic [NumPairs-1:0] fatal_pairs;
  } tag_err_t;

  // tag and written span of a bank word
  typedef struct packed {
    tag_t      tag;
    beat_idx_t first;
    beat_idx_t last;
  } line_meta_t;

  typedef struct packed {
    line_data_t data;
    line_mask_t mask;
  } line_img_t;

  // bank write of one line, which marks it written and records its span
  typedef struct packed {
    logic      valid;
    set_t      set;
    beat_idx_t first;
    beat_idx_t last;
  } bank_wr_t;

  // new line from the lookup pipeline
  typedef struct packed {
    logic      valid;
    pair_t     pair;
    set_t      set;
    way_t      way;
    tag_t      tag;
    epoch_t    epoch;
    way_mask_t same;
    beat_idx_t beat;
  } alloc_req_t;


  // gather register and flush queue entry
  typedef struct packed {
    logic      valid;
    set_t      set;
    way_t      way;
    tag_t      tag;
    epoch_t    epoch;
    logic      rmw;
    beat_idx_t first;
    beat_idx_t last;
    line_img_t img;
  } gather_t;

  // group of ways in one set
  typedef struct packed {
    logic      valid;
    set_t      set;
    way_mask_t ways;
  } set_ways_t;

  // bank read sources
  typedef enum logic [1:0] {
    SrcNone  = 2'd0,
    SrcFlush = 2'd1,
    SrcDrain = 2'd2,
    SrcFwd   = 2'd3
  } bank_src_e;

  // the first uncorrectable word, else the first corrected one, the count of each kind and a
  // flag per uncorrectable word
  typedef struct packed {
    logic                    corr;
    logic                    uncorr;
    logic [WordIdxW-1:0]     word;
    logic [EccSynW-1:0]      syndrome;
    logic [WordCntW-1:0]     corr_cnt;
    logic [WordCntW-1:0]     err_cnt;
    logic [WordsPerLine-1:0] uncorr_words;
  } ecc_info_t;

  typedef struct packed {
    logic      valid;
    bank_src_e src;
    pair_t     pair;
    set_t      set;
    tag_t      tag;
    line_img_t img;
    line_meta_t meta;
    ecc_info_t ecc;
  } bank_rd_t;

  // lookup pipeline entry, from the tag read to the set view
  typedef struct packed {
    logic      valid;
    logic      ahead;
    logic      arrive;
    logic      dirty;
    disc_cnt_t cnt;
    pair_t     pair;
    set_t      set;
    tag_t      tag;
    epoch_t    epoch;
  } lk_req_t;

  typedef enum logic [1:0] {
    DecHit    = 2'd0,
    DecAlloc  = 2'd1,
    DecRefuse = 2'd2
  } lk_dec_e;

  // lookup result, decided in the third stage
  typedef struct packed {
    logic      valid;
    logic      ahead;
    logic      dirty;
    disc_cnt_t cnt;
    pair_t     pair;
    set_t      set;
    tag_t      tag;
    epoch_t    epoch;
    logic      present;
    lk_dec_e   dec;
    refuse_e   reason;
    way_t      way;
    way_mask_t same;
    way_mask_t blocking;
  } lk_dec_t;

  // An uncorrectable tag follows the rule of its own line and is reported at every read. A
  // corrected tag is reported by its write-back in the tag RAMs instead. Nothing is reported for a
  // free way, whose tag is written again at its next allocation.
  function automatic tag_err_t tag_errors(tag_rd_t [NumWays-1:0] rd, line_t [NumWays-1:0] ways,
                                          set_t set, logic valid);
    tag_err_t err;
    int unsigned count;
    err = '0;
    count = 0;
    for (int w = NumWays - 1; w >= 0; w--) begin
      logic live;
      logic settled;
      live = valid && (ways[w].state != LnFree);
      settled = ways[w].state inside {LnCommitted, LnDrain, LnReleased, LnFreeing};
      if (live && rd[w].uncorr) begin
        count++;
        err.valid = 1'b1;
        err.corrected = 1'b0;
        err.fatal = settled;
        err.pair = ways[w].owner;
        err.line = {rd[w].tag, set};
        err.syndrome = rd[w].syndrome;
      end
      for (int p = 0; p < NumPairs; p++) begin
        if (live && rd[w].uncorr && (ways[w].owner == pair_t'(p))) begin
          if (settled) err.fatal_pairs[p] = 1'b1;
          else err.uncorr[p] = 1'b1;
        end
      end
    end
    err.multi = count > 1;
    return err;
  endfunction

  function automatic line_idx_t line_index(set_t set, way_t way);
    return {set, way};
  endfunction

  // round robin: first request at or after the pointer
  function automatic pair_t rr_pair(logic [NumPairs-1:0] req, pair_t ptr);
    pair_t pick;
    pick = '0;
    for (int i = NumPairs - 1; i >= 0; i--) begin
      if (req[i]) pick = pair_t'(i);
    end
    for (int i = NumPairs - 1; i >= 0; i--) begin
      if (req[i] && (pair_t'(i) >= ptr)) pick = pair_t'(i);
    end
    return pick;
  endfunction

  // bit of a per-pair vector, zero for a pair number beyond the build
  function automatic logic pair_bit(logic [NumPairs-1:0] vec, pair_t pair);
    logic val;
    val = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == pair) val = vec[p];
    end
    return val;
  endfunction

  function automatic pair_t next_pair(pair_t pair);
    return (pair == pair_t'(NumPairs - 1)) ? '0 : pair + 1'b1;
  endfunction

  function automatic way_t rr_way(way_mask_t req, way_t ptr);
    way_t pick;
    pick = '0;
    for (int i = NumWays - 1; i >= 0; i--) begin
      if (req[i]) pick = way_t'(i);
    end
    for (int i = NumWays - 1; i >= 0; i--) begin
      if (req[i] && (way_t'(i) >= ptr)) pick = way_t'(i);
    end
    return pick;
  endfunction

endpackage
