// bound into eb_drain_dwrr: a pair that offers a committed line is granted the port within the
// turns of the other pairs, sum over q of (Q_q + L - 1) picks, counting only the cycles in which
// the arbiter can pick and no pair is favoured
module eb_grant_turn_props
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pair_cfg_t   [NumPairs-1:0] cfg_i,
    input logic                       room_i,
    input logic        [NumPairs-1:0] cand_valid_i,
    input drain_cand_t [NumPairs-1:0] cand_i,
    input logic        [NumPairs-1:0] dwr_valid_i,
    input mwr_req_t    [NumPairs-1:0] dwr_i,
    input logic                       dwr_busy_i,
    input logic                       pick_valid_o,
    input pair_t                      pick_o,
    input logic                       pick_ready_i,
    input logic                       dwr_start_o,
    input pair_t                      dwr_pair_o
);

  localparam int unsigned LineBeats = BeatsPerLine;
  localparam int unsigned WaitW = 12;

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  logic live;

  assign live = rst_ni && started_q;

  // weights are set before traffic and stay
  pair_cfg_t [NumPairs-1:0] cfg_q;

  always_ff @(posedge clk_i) begin
    cfg_q <= cfg_i;
  end

  always_comb begin
    if (started_q) assume (cfg_i == cfg_q);
  end

  // an offered line stays offered with its span until picked, a device write until started,
  // and both fit in one line
  logic [NumPairs-1:0] cand_hold_q;
  drain_cand_t [NumPairs-1:0] cand_q;
  logic [NumPairs-1:0] dwr_hold_q;
  mwr_req_t [NumPairs-1:0] dwr_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPairs; p++) begin
      cand_hold_q[p] <= live && cand_valid_i[p] &&
          !(pick_valid_o && pick_ready_i && (pick_o == pair_t'(p)));
      dwr_hold_q[p] <= live && dwr_valid_i[p] && !(dwr_start_o && (dwr_pair_o == pair_t'(p)));
    end
    cand_q <= cand_i;
    dwr_q  <= dwr_i;
  end

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      if (started_q && cand_hold_q[p]) begin
        assume (cand_valid_i[p]);
        assume (cand_i[p] == cand_q[p]);
      end
      if (started_q && dwr_hold_q[p]) begin
        assume (dwr_valid_i[p]);
        assume (dwr_i[p] == dwr_q[p]);
      end
      if (cand_valid_i[p]) assume (cand_i[p].first <= cand_i[p].last);
      if (dwr_valid_i[p]) assume (dwr_i[p].len < 8'(LineBeats));
    end
  end

  // a pick that was not taken is offered again until taken
  logic pick_wait_q;

  always_ff @(posedge clk_i) begin
    pick_wait_q <= live && pick_valid_o && !pick_ready_i;
  end

  // cycles in which the arbiter cannot pick: no room in the line buffer, or a pick not taken
  logic [NumPairs-1:0] excluded;

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      excluded[p] = (pick_valid_o && !pick_ready_i) || (!room_i && !eb_drain_dwrr.hold_q);
    end
  end

  // deficits within their turns: a pair off its turn holds less than a line of deficit, and no
  // pair more than its quantum and a line
  logic settled;

  always_comb begin
    settled = 1'b1;
    for (int p = 0; p < NumPairs; p++) begin
      if ((eb_drain_dwrr.cur_q != pair_t'(p)) && (32'(eb_drain_dwrr.deficit_q[p]) >= LineBeats)) begin
        settled = 1'b0;
      end
      if (32'(eb_drain_dwrr.deficit_q[p]) >=
          4 * ((cfg_i[p].weight == '0) ? 1 : 32'(cfg_i[p].weight)) + LineBeats) begin
        settled = 1'b0;
      end
    end
    // a held pick that moves the turn leaves the holder less than a line of deficit
    if (eb_drain_dwrr.hold_q && (eb_drain_dwrr.hold_pair_q != eb_drain_dwrr.cur_q) &&
        (32'(eb_drain_dwrr.deficit_q[eb_drain_dwrr.cur_q]) >= LineBeats)) begin
      settled = 1'b0;
    end
  end

  logic [NumPairs-1:0] granted;
  logic [NumPairs-1:0][WaitW-1:0] wait_q;
  logic [NumPairs-1:0][WaitW-1:0] bound;

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      granted[p] = (pick_valid_o && pick_ready_i && (pick_o == pair_t'(p))) ||
          (dwr_start_o && (dwr_pair_o == pair_t'(p)));
      bound[p] = WaitW'(1);
      for (int q = 0; q < NumPairs; q++) begin
        if (q != p) begin
          bound[p] = bound[p] + WaitW'(4 * ((cfg_i[q].weight == '0) ? 1 : 32'(cfg_i[q].weight))) +
              WaitW'(LineBeats - 1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPairs; p++) begin
      if (!live || granted[p] || !cand_valid_i[p] || (eb_drain_dwrr.favour_q != '0)) begin
        wait_q[p] <= '0;
      end else if (!excluded[p]) begin
        wait_q[p] <= wait_q[p] + 1'b1;
      end
    end
  end

  // induction aids: the deficits stay settled, the waiting pair's count and the turn holder's
  // deficit together stay within the holder's turn, and the turn holder itself does not wait
  logic aids_ok;

  always_comb begin
    aids_ok = 1'b1;
    for (int p = 0; p < NumPairs; p++) begin
      int unsigned quantum;
      quantum = 4 * ((cfg_i[eb_drain_dwrr.cur_q].weight == '0) ? 1 :
                     32'(cfg_i[eb_drain_dwrr.cur_q].weight));
      if ((eb_drain_dwrr.cur_q != pair_t'(p)) && (wait_q[p] != '0) &&
          (32'(wait_q[p]) + 32'(eb_drain_dwrr.deficit_q[eb_drain_dwrr.cur_q]) >
           quantum + LineBeats - 1)) begin
        aids_ok = 1'b0;
      end
      if ((eb_drain_dwrr.cur_q == pair_t'(p)) && (wait_q[p] != '0)) begin
        aids_ok = 1'b0;
      end
      // a held pick that renews the holder's turn was chosen while no other pair waited
      if (eb_drain_dwrr.hold_q && (eb_drain_dwrr.hold_pair_q == eb_drain_dwrr.cur_q) &&
          (32'(eb_drain_dwrr.deficit_q[eb_drain_dwrr.cur_q]) <
           32'(eb_drain_dwrr.line_cost[eb_drain_dwrr.cur_q])) && (wait_q[p] != '0)) begin
        aids_ok = 1'b0;
      end
    end
    if (eb_drain_dwrr.hold_q && !cand_valid_i[eb_drain_dwrr.hold_pair_q]) aids_ok = 1'b0;
    if (!settled) aids_ok = 1'b0;
  end

  logic within_bound;

  always_comb begin
    within_bound = 1'b1;
    for (int p = 0; p < NumPairs; p++) begin
      if (wait_q[p] > bound[p]) within_bound = 1'b0;
    end
  end

  // reachability: a pair waits one cycle short of the bound
  logic long_wait;

  always_comb begin
    long_wait = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      if (wait_q[p] + 1'b1 == bound[p]) long_wait = 1'b1;
    end
  end

  always_comb begin
    if (live) waits_bound_less_one : cover (long_wait);
  end

  always_comb begin
    if (live) begin
      picked_within_turns : assert (within_bound);
      deficit_in_range : assert (aids_ok);
      if (pick_wait_q) pick_offered_again : assume (pick_valid_o);
    end
  end

endmodule

bind eb_drain_dwrr eb_grant_turn_props u_grant_turn_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cfg_i       (cfg_i),
    .room_i      (room_i),
    .cand_valid_i(cand_valid_i),
    .cand_i      (cand_i),
    .dwr_valid_i (dwr_valid_i),
    .dwr_i       (dwr_i),
    .dwr_busy_i  (dwr_busy_i),
    .pick_valid_o(pick_valid_o),
    .pick_o      (pick_o),
    .pick_ready_i(pick_ready_i),
    .dwr_start_o (dwr_start_o),
    .dwr_pair_o  (dwr_pair_o)
);
