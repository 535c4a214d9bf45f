`include "eb_assert.svh"

module eb_sbuf_order
  import eb_pkg::*;
  import eb_sbuf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  line_t      [NumLines-1:0] lines_i,
    // only the parity of a new line's epoch is counted
    // verilator lint_off UNUSEDSIGNAL
    input  alloc_evt_t                alloc_i,
    // verilator lint_on UNUSEDSIGNAL
    input  bank_wr_t   [ NumWays-1:0] span_wr_i,
    input  logic       [NumPairs-1:0] commit_i,
    input  epoch_t     [NumPairs-1:0] commit_epoch_i,
    // a cycle after the port, like the line state
    input  logic       [NumPairs-1:0] discard_i,
    output batch_t     [NumPairs-1:0] commit_batch_o,

    // lines moved to the candidate queues
    output logic      pick_valid_o,
    output line_idx_t pick_line_o,

    // drain heads
    output logic        [NumPairs-1:0] drain_avail_o,
    output drain_cand_t [NumPairs-1:0] drain_cand_o,
    input  logic                       drain_pop_i,
    input  pair_t                      drain_pop_pair_i,

    // frees
    input  logic                     pin_valid_i,
    input  set_t                     pin_set_i,
    input  logic                     pin_late_valid_i,
    input  set_t                     pin_late_set_i,
    output logic                     free_valid_o,
    output line_idx_t                free_line_o,
    output free_evt_t                free_o,
    output logic                     free_pend_o,
    output set_t                     free_pend_set_o,
    output logic                     free_next_o,
    output set_t                     free_next_set_o,
    output line_cnt_t [NumPairs-1:0] undrained_o
);

  // the two uncommitted epochs of a pair differ in parity
  localparam int unsigned NumEpochs = 2;
  localparam int unsigned CandCntW = $clog2(CandDepth + 1);
  localparam int unsigned BatchNumW = $clog2(NumBatches + 1);

  // open lines per pair and epoch
  line_cnt_t [NumPairs-1:0][NumEpochs-1:0] open_cnt_q;
  line_cnt_t [NumPairs-1:0][NumEpochs-1:0] open_cnt_d;
  line_cnt_t [NumPairs-1:0] commit_lines;

  // counted a cycle late, like the line itself; its epoch cannot commit in that cycle, because
  // the line's first beat still sits in the gather register
  // the late discard also drops a line allocated in the cycle of the discard at the port
  logic alloc_q;
  pair_t alloc_pair_q;
  logic alloc_parity_q;

  always_comb begin
    open_cnt_d = open_cnt_q;
    for (int p = 0; p < NumPairs; p++) begin
      commit_lines[p] = open_cnt_q[p][commit_epoch_i[p][0]];
      if (commit_i[p]) open_cnt_d[p][commit_epoch_i[p][0]] = '0;
      if (alloc_q && (alloc_pair_q == pair_t'(p))) begin
        open_cnt_d[p][alloc_parity_q] = open_cnt_d[p][alloc_parity_q] + 1'b1;
      end
      if (discard_i[p]) open_cnt_d[p] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_cnt_q <= '0;
      alloc_q <= 1'b0;
      alloc_pair_q <= '0;
      alloc_parity_q <= 1'b0;
    end else begin
      open_cnt_q <= open_cnt_d;
      alloc_q <= alloc_i.valid;
      alloc_pair_q <= alloc_i.pair;
      alloc_parity_q <= alloc_i.epoch[0];
    end
  end

  // commit batches, oldest first
  line_cnt_t [NumPairs-1:0][NumBatches-1:0] batch_cnt_q;
  line_cnt_t [NumPairs-1:0][NumBatches-1:0] batch_cnt_d;
  batch_t [NumPairs-1:0] head_q;
  batch_t [NumPairs-1:0] head_d;
  batch_t [NumPairs-1:0] tail_q;
  batch_t [NumPairs-1:0] tail_d;
  logic [NumPairs-1:0][BatchNumW-1:0] nbatch_q;
  logic [NumPairs-1:0][BatchNumW-1:0] nbatch_d;

  // candidate search, one new candidate per cycle over all pairs
  typedef struct packed {
    logic      valid;
    pair_t     pair;
    line_idx_t line;
    logic      front;
    batch_t    batch;
  } search_t;

  typedef struct packed {
    logic      valid;
    pair_t     pair;
    line_idx_t line;
    batch_t    batch;
  } pick_t;

  localparam int unsigned InflightW = CandCntW + 1;

  search_t s2_q;
  pick_t s3_q;
  way_mask_t [NumSets-1:0] front_ways;
  way_mask_t [NumSets-1:0] batch_ways;
  logic [NumSets-1:0] front_vec;
  logic [NumSets-1:0] batch_vec;
  logic front_any;
  logic batch_any;
  set_t front_set;
  set_t batch_set;
  logic s1_req;

  // One pair is searched a cycle, chosen a cycle ahead among the pairs with committed lines in
  // batches, so the line vectors are formed for that pair alone.
  logic search_valid_q;
  pair_t search_q;
  batch_t search_head_q;

  drain_cand_t [NumPairs-1:0][CandDepth-1:0] cq_q;
  drain_cand_t [NumPairs-1:0][CandDepth-1:0] cq_d;
  logic [NumPairs-1:0][CandCntW-1:0] cq_cnt_q;
  logic [NumPairs-1:0][CandCntW-1:0] cq_cnt_d;

  function automatic logic drain_ready(line_state_e state, way_mask_t older, pair_t owner,
                                       logic written, pair_t pair);
    return (state == LnCommitted) && (older == '0) && (owner == pair) && written;
  endfunction

  always_comb begin
    for (int s = 0; s < NumSets; s++) begin
      for (int w = 0; w < NumWays; w++) begin
        logic ready;
        ready = drain_ready(
            lines_i[s*NumWays+w].state,
            lines_i[s*NumWays+w].older,
            lines_i[s*NumWays+w].owner,
            lines_i[s*NumWays+w].written,
            search_q
        );
        front_ways[s][w] = ready && lines_i[s*NumWays+w].front;
        batch_ways[s][w] = ready && (lines_i[s*NumWays+w].batch == search_head_q);
      end
      front_vec[s] = |front_ways[s];
      batch_vec[s] = |batch_ways[s];
      // the sets in the second and third stages have not been marked yet
      if ((s2_q.valid && (s2_q.pair == search_q) && (s2_q.line[LineIdxW-1:WayW] == set_t'(s))) ||
          (s3_q.valid && (s3_q.pair == search_q) && (s3_q.line[LineIdxW-1:WayW] == set_t'(s))))
      begin
        front_vec[s] = 1'b0;
        batch_vec[s] = 1'b0;
      end
    end
  end

  eb_find_first #(
      .Width(NumSets)
  ) u_front_first (
      .vec_i  (front_vec),
      .valid_o(front_any),
      .idx_o  (front_set)
  );

  eb_find_first #(
      .Width(NumSets)
  ) u_batch_first (
      .vec_i  (batch_vec),
      .valid_o(batch_any),
      .idx_o  (batch_set)
  );

  logic [NumPairs-1:0] room;
  for (genvar p = 0; p < NumPairs; p++) begin : g_room
    logic [InflightW-1:0] held;
    assign held = InflightW'(cq_cnt_q[p]) +
                  InflightW'(s2_q.valid && (s2_q.pair == pair_t'(p))) +
                  InflightW'(s3_q.valid && (s3_q.pair == pair_t'(p)));
    assign room[p] = held < InflightW'(CandDepth);
  end

  assign s1_req = search_valid_q && (front_any || batch_any) && pair_bit(room, search_q);

  // The way is chosen in the first stage. A committed line stays ready until its pick, its batch
  // stays the head while it is counted there, and a front line keeps its flag, so the choice
  // holds in the second stage.
  set_t s1_set;
  way_mask_t s1_ways;
  way_t s1_way;
  assign s1_set  = front_any ? front_set : batch_set;
  assign s1_ways = front_any ? front_ways[front_set] : batch_ways[batch_set];
  always_comb begin
    s1_way = '0;
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (s1_ways[w]) s1_way = way_t'(w);
    end
  end

  // a front line's batch is read from its own state
  batch_t pick_batch;
  assign pick_batch = s2_q.front ? lines_i[s2_q.line].batch : s2_q.batch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s3_q <= '0;
    else s3_q <= '{valid: s2_q.valid, pair: s2_q.pair, line: s2_q.line, batch: pick_batch};
  end

  // The pick marks the line from the third stage, to keep the set read of the second stage off
  // the line registers. A committed line changes only by this pick, so it stays ready until then.
  assign pick_valid_o = s3_q.valid;
  assign pick_line_o  = s3_q.line;

  // written span of every line, as its bank word holds it
  beat_idx_t [NumWays-1:0][NumSets-1:0] first_q;
  beat_idx_t [NumWays-1:0][NumSets-1:0] last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
      last_q  <= '0;
    end else begin
      for (int w = 0; w < NumWays; w++) begin
        if (span_wr_i[w].valid) begin
          first_q[w][span_wr_i[w].set] <= span_wr_i[w].first;
          last_q[w][span_wr_i[w].set]  <= span_wr_i[w].last;
        end
      end
    end
  end

  // Third stage reads the picked line, which no longer changes. The tag is not known before
  // the bank word is read, so the candidate's address holds the set alone.
  drain_cand_t s3_cand;
  batch_t s3_batch;
  assign s3_cand = '{
          line: s3_q.line,
          addr: line_addr_t'(s3_q.line[LineIdxW-1:WayW]),
          first: first_q[s3_q.line[WayW-1:0]][s3_q.line[LineIdxW-1:WayW]],
          last: last_q[s3_q.line[WayW-1:0]][s3_q.line[LineIdxW-1:WayW]]
      };
  assign s3_batch = s3_q.batch;

  // candidate queues and batch counts
  always_comb begin
    line_cnt_t [NumEpochs-1:0] batch_sum;
    cq_d = cq_q;
    cq_cnt_d = cq_cnt_q;
    batch_cnt_d = batch_cnt_q;
    head_d = head_q;
    tail_d = tail_q;
    nbatch_d = nbatch_q;
    for (int p = 0; p < NumPairs; p++) begin
      commit_batch_o[p] = (nbatch_q[p] < BatchNumW'(NumBatches)) ? tail_q[p] : tail_q[p] - 1'b1;

      // pop then push
      if (drain_pop_i && (drain_pop_pair_i == pair_t'(p))) begin
        for (int i = 0; i < CandDepth - 1; i++) cq_d[p][i] = cq_q[p][i+1];
        cq_cnt_d[p] = cq_cnt_q[p] - 1'b1;
      end
      if (s3_q.valid && (s3_q.pair == pair_t'(p))) begin
        cq_d[p][cq_cnt_d[p]] = s3_cand;
        cq_cnt_d[p] = cq_cnt_d[p] + 1'b1;
        batch_cnt_d[p][s3_batch] = batch_cnt_d[p][s3_batch] - 1'b1;
      end

      // retire an empty head batch
      if ((nbatch_q[p] != '0) && (batch_cnt_q[p][head_q[p]] == '0)) begin
        head_d[p]   = head_q[p] + 1'b1;
        nbatch_d[p] = nbatch_q[p] - 1'b1;
      end

      // open a batch at commit, or join the youngest when all are in use; the sums for every
      // epoch are formed first, so the late commit epoch only selects
      for (int e = 0; e < NumEpochs; e++) begin
        batch_sum[e] = batch_cnt_d[p][commit_batch_o[p]] + open_cnt_q[p][e];
      end
      if (commit_i[p] && (commit_lines[p] != '0)) begin
        if (nbatch_q[p] < BatchNumW'(NumBatches)) begin
          tail_d[p]   = tail_q[p] + 1'b1;
          nbatch_d[p] = nbatch_d[p] + 1'b1;
        end
        batch_cnt_d[p][commit_batch_o[p]] = batch_sum[commit_epoch_i[p][0]];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_q <= '0;
      cq_cnt_q <= '0;
      batch_cnt_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      nbatch_q <= '0;
    end else begin
      cq_q <= cq_d;
      cq_cnt_q <= cq_cnt_d;
      batch_cnt_q <= batch_cnt_d;
      head_q <= head_d;
      tail_q <= tail_d;
      nbatch_q <= nbatch_d;
    end
  end

  // next pair to search, round robin among the pairs with lines in batches
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q <= '0;
      search_valid_q <= 1'b0;
      search_q <= '0;
      search_head_q <= '0;
    end else begin
      logic [NumPairs-1:0] want;
      pair_t next;
      s2_q <= '{
          valid: s1_req,
          pair: search_q,
          line: line_index(s1_set, s1_way),
          front: front_any,
          batch: search_head_q
      };
      for (int p = 0; p < NumPairs; p++) want[p] = nbatch_d[p] != '0;
      next = rr_pair(want, next_pair(search_q));
      search_valid_q <= |want;
      search_q <= next;
      search_head_q <= '0;
      for (int p = 0; p < NumPairs; p++) begin
        if (pair_t'(p) == next) search_head_q <= head_d[p];
      end
    end
  end

  for (genvar p = 0; p < NumPairs; p++) begin : g_heads
    assign drain_avail_o[p] = cq_cnt_q[p] != '0;
    assign drain_cand_o[p]  = cq_q[p][0];
  end

  // free picker
  way_mask_t [NumSets-1:0] freeing_ways;
  logic [NumSets-1:0] freeing_vec;
  logic freeing_any;
  set_t freeing_set;
  logic fs2_valid_q;
  set_t fs2_set_q;

  always_comb begin
    for (int s = 0; s < NumSets; s++) begin
      for (int w = 0; w < NumWays; w++) begin
        freeing_ways[s][w] = lines_i[s*NumWays+w].state == LnFreeing;
      end
      freeing_vec[s] = |freeing_ways[s];
      if (fs2_valid_q && (fs2_set_q == set_t'(s))) freeing_vec[s] = 1'b0;
    end
  end

  eb_find_first #(
      .Width(NumSets)
  ) u_free_first (
      .vec_i  (freeing_vec),
      .valid_o(freeing_any),
      .idx_o  (freeing_set)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fs2_valid_q <= 1'b0;
      fs2_set_q   <= '0;
    end else begin
      fs2_valid_q <= freeing_any;
      fs2_set_q   <= freeing_set;
    end
  end

  // a lookup pinning this set in this or the last cycle keeps its lines
  // the quota event leaves one cycle after the line state, to keep the pin check off the port
  free_evt_t free_d;
  way_mask_t fs2_ways;
  assign fs2_ways = freeing_ways[fs2_set_q];

  always_comb begin
    free_valid_o = 1'b0;
    free_line_o = '0;
    free_d = '0;
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (fs2_valid_q && fs2_ways[w] && !(pin_valid_i && (pin_set_i == fs2_set_q)) &&
              !(pin_late_valid_i && (pin_late_set_i == fs2_set_q))) begin
        free_valid_o = 1'b1;
        free_line_o  = line_index(fs2_set_q, way_t'(w));
        free_d.pair  = lines_i[line_index(fs2_set_q, way_t'(w))].owner;
      end
    end
    free_d.valid = free_valid_o;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) free_o <= '0;
    else free_o <= free_d;
  end
  assign free_pend_o = fs2_valid_q;
  assign free_pend_set_o = fs2_set_q;
  assign free_next_o = freeing_any;
  assign free_next_set_o = freeing_set;

  // committed lines not yet freed
  line_cnt_t [NumPairs-1:0] undrained_q;
  line_cnt_t [NumPairs-1:0] undrained_d;
  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      line_cnt_t base;
      line_cnt_t [NumEpochs-1:0] sum;
      base = undrained_q[p] - LineCntW'(free_o.valid && (free_o.pair == pair_t'(p)));
      for (int e = 0; e < NumEpochs; e++) sum[e] = base + open_cnt_q[p][e];
      undrained_d[p] = commit_i[p] ? sum[commit_epoch_i[p][0]] : base;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) undrained_q <= '0;
    else undrained_q <= undrained_d;
  end
  assign undrained_o = undrained_q;

  `EB_ASSERT(ChosenLineReady,
             s2_q.valid |-> drain_ready(lines_i[s2_q.line].state, lines_i[s2_q.line].older,
                                        lines_i[s2_q.line].owner, lines_i[s2_q.line].written,
                                        s2_q.pair) &&
                 (s2_q.front ? lines_i[s2_q.line].front :
                               (lines_i[s2_q.line].batch == s2_q.batch)))

  for (genvar p = 0; p < NumPairs; p++) begin : g_checks
    `EB_ASSERT(CandQueueBound, cq_cnt_q[p] <= CandCntW'(CandDepth))
    `EB_ASSERT(PopOnlyAvail, (drain_pop_i && (drain_pop_pair_i == pair_t'(p))) |-> drain_avail_o[p])
    `EB_ASSERT(BatchBound, nbatch_q[p] <= BatchNumW'(NumBatches))
  end

endmodule
