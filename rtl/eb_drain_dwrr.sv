`include "eb_assert.svh"

module eb_drain_dwrr
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pair_cfg_t [NumPairs-1:0] cfg_i,
    input logic                     room_i,
    input logic      [NumPairs-1:0] favour_i,

    // requests
    input logic        [NumPairs-1:0] cand_valid_i,
    input drain_cand_t [NumPairs-1:0] cand_i,
    input logic        [NumPairs-1:0] dwr_valid_i,
    input mwr_req_t    [NumPairs-1:0] dwr_i,
    input logic                       dwr_busy_i,

    // line pick towards the store buffer
    output logic  pick_valid_o,
    output pair_t pick_o,
    input  logic  pick_ready_i,

    // device write start towards the assembler
    output logic  dwr_start_o,
    output pair_t dwr_pair_o,

    output logic fire_o
);

  localparam int unsigned DeficitW = WeightW + 3;
  localparam int unsigned CostW = BeatIdxW + 1;
  localparam int unsigned PairSlots = 2 ** PairW;

  typedef logic [DeficitW-1:0] deficit_t;

  deficit_t [PairSlots-1:0] deficit_d;
  deficit_t [PairSlots-1:0] deficit_q;
  pair_t                    cur_d;
  pair_t                    cur_q;
  logic                     hold_d;
  logic                     hold_q;
  pair_t                    hold_pair_d;
  pair_t                    hold_pair_q;

  logic     [ NumPairs-1:0] favour_q;
  logic     [PairSlots-1:0] wants;
  logic     [PairSlots-1:0] req;
  logic     [PairSlots-1:0] use_dwr;
  logic     [    CostW-1:0] line_cost   [PairSlots];
  logic     [    CostW-1:0] cost        [PairSlots];
  deficit_t [PairSlots-1:0] quantum;

  logic                     next_valid;
  pair_t                    next_pair;
  logic                     sel_valid;
  pair_t                    sel;
  logic                     sel_dwr;
  logic                     stay;
  deficit_t                 sel_cost;

  // per pair request, cost and quantum, with idle entries for pair numbers past the build
  always_comb begin
    wants     = '0;
    use_dwr   = '0;
    line_cost = '{default: '0};
    cost      = '{default: '0};
    quantum   = '0;
    for (int p = 0; p < NumPairs; p++) begin
      use_dwr[p]   = dwr_valid_i[p] && !dwr_busy_i;
      wants[p]     = cand_valid_i[p] || use_dwr[p];
      line_cost[p] = CostW'(cand_i[p].last - cand_i[p].first) + 1'b1;
      if (use_dwr[p]) begin
        cost[p] = CostW'(dwr_i[p].len[BeatIdxW-1:0]) + 1'b1;
      end else begin
        cost[p] = line_cost[p];
      end
      // a weight of zero is served as weight one
      if (cfg_i[p].weight == '0) begin
        quantum[p] = deficit_t'(4);
      end else begin
        quantum[p] = deficit_t'({cfg_i[p].weight, 2'b00});
      end
    end
  end

  // while a pair is starved only the pairs that hold borrowed lines compete
  assign req = (|(wants & PairSlots'(favour_q))) ? (wants & PairSlots'(favour_q)) : wants;

  // next requester after the current pair, the current pair last
  always_comb begin
    next_valid = 1'b0;
    next_pair  = cur_q;
    for (int k = NumPairs; k >= 1; k--) begin
      if (req[PairW'((32'(cur_q)+k)%NumPairs)]) begin
        next_valid = 1'b1;
        next_pair  = PairW'((32'(cur_q) + k) % NumPairs);
      end
    end
  end

  // selection, a held pick keeps its pair
  always_comb begin
    stay      = 1'b0;
    sel_valid = 1'b0;
    sel       = cur_q;
    sel_dwr   = 1'b0;
    sel_cost  = DeficitW'(line_cost[hold_pair_q]);
    if (hold_q) begin
      sel_valid = 1'b1;
      sel       = hold_pair_q;
      stay      = (hold_pair_q == cur_q) && (deficit_q[cur_q] >= sel_cost);
    end else if (room_i) begin
      stay      = req[cur_q] && (deficit_q[cur_q] >= DeficitW'(cost[cur_q]));
      sel_valid = stay || next_valid;
      sel       = stay ? cur_q : next_pair;
      sel_dwr   = use_dwr[sel];
      sel_cost  = DeficitW'(cost[sel]);
    end
  end

  assign pick_valid_o = sel_valid && !sel_dwr;
  assign pick_o       = sel;
  assign dwr_start_o  = sel_valid && sel_dwr;
  assign dwr_pair_o   = sel;
  assign fire_o       = dwr_start_o || (pick_valid_o && pick_ready_i);

  // deficit and round update
  always_comb begin
    deficit_d   = deficit_q;
    cur_d       = cur_q;
    hold_d      = hold_q;
    hold_pair_d = hold_pair_q;

    // a turn lost to favour must not keep its deficit, or the next turn overruns the quantum
    if (!req[cur_q] && !hold_q) begin
      deficit_d[cur_q] = '0;
    end

    if (fire_o) begin
      hold_d = 1'b0;
      if (stay) begin
        deficit_d[sel] = deficit_q[sel] - sel_cost;
      end else begin
        deficit_d[sel] = deficit_q[sel] + quantum[sel] - sel_cost;
        cur_d          = sel;
      end
    end else if (pick_valid_o) begin
      hold_d      = 1'b1;
      hold_pair_d = sel;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      favour_q    <= '0;
      deficit_q   <= '0;
      cur_q       <= '0;
      hold_q      <= 1'b0;
      hold_pair_q <= '0;
    end else begin
      favour_q    <= favour_i;
      deficit_q   <= deficit_d;
      cur_q       <= cur_d;
      hold_q      <= hold_d;
      hold_pair_q <= hold_pair_d;
    end
  end

  `EB_ASSERT(held_pick_stays_valid, hold_q |-> cand_valid_i[hold_pair_q])
  `EB_ASSERT(pick_stable, pick_valid_o && !pick_ready_i |=> pick_valid_o && $stable(pick_o))
  `EB_ASSERT(dwr_burst_fits_line, dwr_start_o |-> dwr_i[dwr_pair_o].len < 8'(BeatsPerLine))
  `EB_ASSERT(cand_beats_ordered, pick_valid_o |-> cand_i[pick_o].first <= cand_i[pick_o].last)

endmodule
