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
  localparam int unsigned WordsPerLine = LineW / EccDataW + 1;
  localparam int unsigned WordIdxW = $clog2(WordsPerLine);
  localparam int unsigned WordCntW = $clog2(WordsPerLine + 1);
  localparam int unsigned BankW = WordsPerLine * EccCodeW;
  // every value of pair_t, so that a vector read by a pair number has no missing entry
  localparam int unsigned PairSlots = 2 ** PairW;

  typedef logic [NumWays-1:0] way_mask_t;
  typedef logic [BatchW-1:0] batch_t;

  typedef struct packed {
    line_state_e state;
    pair_t       owner;
    epoch_t      epoch;
    tag_t        tag;
    way_mask_t   same;
    way_mask_t   older;
    beat_idx_t   first;
    beat_idx_t   last;
    batch_t      batch;
    logic        front;
  } line_t;

  typedef struct packed {
    line_data_t data;
    line_mask_t mask;
  } line_img_t;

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

  // written beat span of a line
  typedef struct packed {
    logic      valid;
    line_idx_t line;
    beat_idx_t first;
    beat_idx_t last;
  } span_upd_t;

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
    ecc_info_t ecc;
  } bank_rd_t;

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
