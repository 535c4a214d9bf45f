`include "eb_assert.svh"

module eb_sbuf_fwd
  import eb_pkg::*;
  import eb_sbuf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic         fwd_lk_valid_i,
    input  fwd_lookup_t  fwd_lk_i,
    output logic         fwd_lk_ready_o,
    output logic         fwd_ov_valid_o,
    output fwd_overlay_t fwd_ov_o,
    input  logic         fwd_unpin_valid_i,
    input  trk_t         fwd_unpin_i,

    // line state of the first stage's set, through a port shared with the atomic unit, which
    // holds it while busy
    output set_t                                  state_set_o,
    input  line_t  [NumWays-1:0]                  state_i,
    input  logic                                  state_busy_i,
    input logic    [NumPairs-1:0]                 newest_i,
    input logic    [NumPairs-1:0]                 commit_i,
    input epoch_t  [NumPairs-1:0]                 commit_epoch_i,
    input logic    [NumPairs-1:0]                 discard_i,
    input gather_t [NumPairs-1:0]                 gather_i,
    input gather_t [NumPairs-1:0][FlushDepth-1:0] queue_i,

    // tag RAM of fwd, read for the lookup that holds the first stage next
    output logic                  tag_re_o,
    output set_t                  tag_set_o,
    input  tag_rd_t [NumWays-1:0] tag_i,
    output tag_err_t              tag_err_o,

    // way bank reads
    output logic      [NumWays-1:0] bank_req_o,
    output set_t                    bank_set_o,
    output tag_t                    bank_tag_o,
    input  logic      [NumWays-1:0] bank_gnt_i,
    input  bank_rd_t  [NumWays-1:0] bank_rd_i,
    output pair_t     [NumWays-1:0] way_owner_o,
    output way_mask_t               way_settled_o,

    // pins
    output set_ways_t pin_o,
    output set_ways_t release_o,
    input  logic      drain_free_valid_i,
    input  line_idx_t drain_free_line_i,
    output logic      drain_free_pinned_o
);

  localparam int unsigned NumSrc = NumWays + 1;
  // a way's rank is the number of read ways it is newer than; the gather register ranks above all
  localparam int unsigned RankW = $clog2(NumSrc);
  localparam logic [RankW-1:0] GatherRank = RankW'(NumWays);

  typedef struct packed {
    logic  valid;
    pair_t pair;
    set_t  set;
    tag_t  tag;
    trk_t  trk;
  } f1_t;

  typedef struct packed {
    logic                          valid;
    set_t                          set;
    tag_t                          tag;
    trk_t                          trk;
    logic [NumWays-1:0][RankW-1:0] rank;
    pair_t [NumWays-1:0]           owner;
    way_mask_t                     settled;
  } f2_t;

  f1_t f1_q;
  f1_t skid_q;
  f1_t lk_in;
  logic f1_free;
  f2_t f2_q;
  f2_t f2_d;
  way_mask_t f2_rd;
  way_mask_t pend_q;
  way_mask_t wait_q;
  // overlay built as the bank words arrive, with the rank of the source of each byte
  line_img_t acc_q;
  logic [LineBytes-1:0][RankW-1:0] acc_rank_q;
  set_ways_t [NumPins-1:0] pins_q;

  logic f1_stall;
  logic f1_adv;
  logic f1_gather_hit;
  logic f1_gather_rmw;
  way_t f1_gather_way;
  line_img_t f1_gather_img;
  gather_t [FlushDepth-1:0] f1_queue;
  way_mask_t contrib;
  logic f2_done;

  assign f2_done = f2_q.valid && (pend_q == '0) && (wait_q == '0);
  // a lookup that finds the first stage busy waits in a skid register, so ready comes from a flop
  assign fwd_lk_ready_o = rst_ni && !skid_q.valid;
  assign f1_free = !f1_q.valid || f1_adv;
  assign lk_in = '{
          valid: fwd_lk_valid_i,
          pair: fwd_lk_i.pair,
          set: fwd_lk_i.line[SetW-1:0],
          tag: fwd_lk_i.line[LineAddrW-1:SetW],
          trk: fwd_lk_i.tag
      };

  assign tag_re_o  = rst_ni && (!f1_free ? f1_q.valid : (skid_q.valid || lk_in.valid));
  assign tag_set_o = !f1_free ? f1_q.set : skid_q.valid ? skid_q.set : lk_in.set;

  // the reader's own gather register and flush queue
  always_comb begin
    f1_gather_hit = 1'b0;
    f1_gather_rmw = 1'b0;
    f1_gather_way = '0;
    f1_gather_img = '0;
    f1_queue = '0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == f1_q.pair) begin
        f1_gather_hit = gather_i[p].valid && (gather_i[p].set == f1_q.set) &&
                        (gather_i[p].tag == f1_q.tag);
        f1_gather_rmw = gather_i[p].rmw;
        f1_gather_way = gather_i[p].way;
        f1_gather_img = gather_i[p].img;
        f1_queue = queue_i[p];
      end
    end
  end

  // of the reader's two open copies, the one of its newest epoch
  logic f1_newest;
  assign f1_newest = pair_bit(newest_i, f1_q.pair);

  // The line state takes a commit or a discard a cycle after the ports, in the cycle the set is
  // read here, so the view applies it: such a line counts as committed, newer than every copy
  // committed before and ordered by pair against the other lines of that commit, or as gone.
  way_mask_t committing;
  way_mask_t dropped;
  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      line_state_e state;
      pair_t owner;
      logic parity;
      state = state_i[w].state;
      owner = state_i[w].owner;
      parity = '0;
      for (int p = 0; p < NumPairs; p++) begin
        if (pair_t'(p) == owner) parity = commit_epoch_i[p][0];
      end
      committing[w] = (state == LnOpen) && pair_bit(commit_i, owner) &&
          (parity == state_i[w].parity);
      dropped[w] = (state == LnOpen) && pair_bit(discard_i, owner) && !committing[w];
    end
  end

  // set view and layer order
  always_comb begin
    logic [NumWays-1:0][NumWays-1:0] newer;
    newer = '0;
    f2_rd = '0;
    f2_d.valid = 1'b1;
    f2_d.set = f1_q.set;
    f2_d.tag = f1_q.tag;
    f2_d.trk = f1_q.trk;
    f1_stall = 1'b0;
    for (int i = 0; i < FlushDepth; i++) begin
      if (f1_queue[i].valid && (f1_queue[i].set == f1_q.set) && (f1_queue[i].tag == f1_q.tag)) begin
        f1_stall = 1'b1;
      end
    end
    for (int w = 0; w < NumWays; w++) begin
      line_state_e state;
      pair_t owner;
      state = state_i[w].state;
      owner = state_i[w].owner;
      f2_d.owner[w] = owner;
      f2_d.settled[w] = (state inside {LnCommitted, LnDrain, LnReleased, LnFreeing}) ||
          committing[w];
      contrib[w] = !tag_i[w].uncorr && (tag_i[w].tag == f1_q.tag) &&
          (f2_d.settled[w] || ((state == LnOpen) && (owner == f1_q.pair) && !dropped[w]));
    end
    // a line not yet written still holds the previous occupant's bank word
    for (int w = 0; w < NumWays; w++) begin
      f2_rd[w] = contrib[w] && state_i[w].written;
    end
    if (f1_gather_hit && !f1_gather_rmw) f2_rd[f1_gather_way] = 1'b0;
    for (int i = 0; i < NumWays; i++) begin
      for (int j = 0; j < NumWays; j++) begin
        if (committing[i] && committing[j]) begin
          newer[i][j] = f2_d.owner[j] < f2_d.owner[i];
        end else if (committing[i]) begin
          newer[i][j] = f2_d.settled[j];
        end else if (committing[j]) begin
          newer[i][j] = !f2_d.settled[i];
        end else if (f2_d.settled[i] && f2_d.settled[j]) begin
          newer[i][j] = state_i[i].older[j];
        end else if (!f2_d.settled[i] && !f2_d.settled[j]) begin
          // only the reader's own open lines take part, and two of them differ in parity
          newer[i][j] = (state_i[i].parity == f1_newest) &&
              (state_i[j].parity != f1_newest);
        end else begin
          newer[i][j] = !f2_d.settled[i];
        end
      end
    end
    for (int i = 0; i < NumWays; i++) begin
      f2_d.rank[i] = '0;
      for (int j = 0; j < NumWays; j++) begin
        if (f2_rd[j] && newer[i][j]) f2_d.rank[i] = f2_d.rank[i] + 1'b1;
      end
    end
  end

  assign f1_adv = f1_q.valid && !f1_stall && !state_busy_i && (!f2_q.valid || f2_done);
  assign state_set_o = f1_q.set;

  // tag errors, once per lookup
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tag_err_o <= '0;
    else tag_err_o <= tag_errors(tag_i, state_i, f1_q.set, f1_adv);
  end
  assign pin_o = '{valid: f1_adv, set: f1_q.set, ways: contrib};

  // bank reads of the contributing ways
  assign bank_req_o = f2_q.valid ? pend_q : '0;
  assign bank_set_o = f2_q.set;
  assign bank_tag_o = f2_q.tag;
  assign way_owner_o = f2_q.owner;
  assign way_settled_o = f2_q.settled;

  // Overlay, newest byte wins. The read ways are ordered, so their ranks differ, and a byte
  // is taken from an arriving word whose rank is above the byte's present source.
  line_img_t acc_d;
  logic [LineBytes-1:0][RankW-1:0] acc_rank_d;
  always_comb begin
    way_mask_t arrive;
    for (int w = 0; w < NumWays; w++) begin
      arrive[w] = wait_q[w] && bank_rd_i[w].valid && (bank_rd_i[w].src == SrcFwd);
    end
    acc_d = acc_q;
    acc_rank_d = acc_rank_q;
    for (int b = 0; b < LineBytes; b++) begin
      for (int w = 0; w < NumWays; w++) begin
        if (arrive[w] && bank_rd_i[w].img.mask[b] &&
            (!acc_d.mask[b] || (f2_q.rank[w] > acc_rank_d[b]))) begin
          acc_d.data[b*8+:8] = bank_rd_i[w].img.data[b*8+:8];
          acc_d.mask[b] = 1'b1;
          acc_rank_d[b] = f2_q.rank[w];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_q <= '0;
      skid_q <= '0;
      f2_q <= '0;
      pend_q <= '0;
      wait_q <= '0;
      acc_q <= '0;
      acc_rank_q <= '0;
      fwd_ov_valid_o <= 1'b0;
      fwd_ov_o <= '0;
    end else begin
      if (f1_free) begin
        f1_q   <= skid_q.valid ? skid_q : lk_in;
        skid_q <= '0;
      end else if (!skid_q.valid) begin
        skid_q <= lk_in;
      end
      fwd_ov_valid_o <= f2_done;
      if (f2_done) fwd_ov_o <= '{tag: f2_q.trk, data: acc_q.data, mask: acc_q.mask};
      if (f1_adv) begin
        f2_q <= f2_d;
        pend_q <= f2_rd;
        wait_q <= '0;
        acc_q.data <= f1_gather_img.data;
        acc_q.mask <= f1_gather_hit ? f1_gather_img.mask : '0;
        acc_rank_q <= {LineBytes{GatherRank}};
      end else begin
        if (f2_done) f2_q.valid <= 1'b0;
        pend_q <= pend_q & ~bank_gnt_i;
        wait_q <= pend_q & bank_gnt_i;
        acc_q <= acc_d;
        acc_rank_q <= acc_rank_d;
      end
    end
  end

  // pins, one set of ways per tracker
  logic [NumPins-1:0] others;
  set_ways_t unpin_ent;
  always_comb begin
    way_mask_t keep;
    logic pinned;
    set_t free_set;
    way_t free_way;
    unpin_ent = pins_q[fwd_unpin_i];
    keep = '0;
    for (int e = 0; e < NumPins; e++) begin
      others[e] = pins_q[e].valid && !(fwd_unpin_valid_i && (trk_t'(e) == fwd_unpin_i));
      if (others[e] && (pins_q[e].set == unpin_ent.set)) keep = keep | pins_q[e].ways;
    end
    if (pin_o.valid && (pin_o.set == unpin_ent.set)) keep = keep | pin_o.ways;
    release_o = '{
        valid: fwd_unpin_valid_i && unpin_ent.valid,
        set: unpin_ent.set,
        ways: unpin_ent.ways & ~keep
    };

    free_set = drain_free_line_i[LineIdxW-1:WayW];
    free_way = drain_free_line_i[WayW-1:0];
    pinned = pin_o.valid && (pin_o.set == free_set) && pin_o.ways[free_way];
    for (int e = 0; e < NumPins; e++) begin
      if (others[e] && (pins_q[e].set == free_set) && pins_q[e].ways[free_way]) pinned = 1'b1;
    end
    drain_free_pinned_o = drain_free_valid_i && pinned;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pins_q <= '0;
    end else begin
      if (fwd_unpin_valid_i) pins_q[fwd_unpin_i] <= '0;
      if (f1_adv) pins_q[f1_q.trk] <= '{valid: 1'b1, set: f1_q.set, ways: contrib};
    end
  end

  `EB_ASSERT(OverlayOnePerLookup, f2_done |-> f2_q.valid)
  `EB_ASSERT(
      UnpinKnownTag,
      fwd_unpin_valid_i |-> pins_q[fwd_unpin_i].valid || (f1_adv && (f1_q.trk == fwd_unpin_i)))
  `EB_ASSERT(GrantOnlyRequested, (bank_gnt_i & ~bank_req_o) == '0)

endmodule
