// bound into eb_drain: a pair that offers a committed line or a released device write is picked
// within the turn bound of the specification, not counting the cycles it excludes
module eb_grant_bound_props
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input mgr_req_t                 mgr_req_o,
    input mgr_rsp_t                 mgr_rsp_i,
    input pair_cfg_t [NumPairs-1:0] cfg_i,
    input logic      [NumPairs-1:0] cand_valid_i,
    input drain_cand_t [NumPairs-1:0] cand_i,
    input logic      [NumPairs-1:0] dwr_valid_i,
    input mwr_req_t  [NumPairs-1:0] dwr_i,
    input logic                     pick_valid_o,
    input pair_t                    pick_o,
    input logic                     pick_ready_i,
    input logic                     line_valid_i,
    input drain_line_t              line_i,
    input logic                     free_valid_o,
    input line_idx_t                free_o
);

  localparam int unsigned LineBeats = BeatsPerLine;
  localparam int unsigned BufLines = 12;
  localparam int unsigned WaitW = 12;
  // weights are kept small so that the bound lies within reach of the proof
  localparam int unsigned MaxWeight = 1;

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
    for (int p = 0; p < NumPairs; p++) begin
      assume (32'(cfg_i[p].weight) <= MaxWeight);
    end
    if (started_q) assume (cfg_i == cfg_q);
  end

  // a committed line stays offered until picked, with its span fixed, and a device write keeps
  // its beat until taken
  logic [NumPairs-1:0] cand_hold_q;
  drain_cand_t [NumPairs-1:0] cand_q;
  logic [NumPairs-1:0] dwr_hold_q;
  mwr_req_t [NumPairs-1:0] dwr_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPairs; p++) begin
      cand_hold_q[p] <= live && cand_valid_i[p] &&
          !(pick_valid_o && pick_ready_i && (pick_o == pair_t'(p)));
      dwr_hold_q[p] <= live && dwr_valid_i[p] && !eb_drain.dwr_ready_o[p];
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

  // the store buffer hands over the picked lines in order, each a few cycles after its pick
  // (modelled as a queue of picks whose head may be handed over in any later cycle)
  localparam int unsigned PickQueue = 4;
  logic [$clog2(PickQueue+1)-1:0] picks_q;
  pair_t [PickQueue-1:0] pick_pair_q;

  always_ff @(posedge clk_i) begin
    if (!live) begin
      picks_q <= '0;
    end else begin
      logic [$clog2(PickQueue+1)-1:0] count;
      pair_t [PickQueue-1:0] pairs;
      count = picks_q;
      pairs = pick_pair_q;
      if (line_valid_i && eb_drain.line_ready_o) begin
        for (int i = 0; i < PickQueue - 1; i++) pairs[i] = pairs[i+1];
        count = count - 1'b1;
      end
      if (pick_valid_o && pick_ready_i) begin
        pairs[count] = pick_o;
        count = count + 1'b1;
      end
      picks_q <= count;
      pick_pair_q <= pairs;
    end
  end

  always_comb begin
    assume (picks_q < PickQueue || !pick_ready_i);
    if (line_valid_i) begin
      assume (picks_q != '0);
      assume (line_i.pair == pick_pair_q[0]);
      assume (line_i.first <= line_i.last);
    end
  end

  // the manager answers only writes it has taken
  always_comb begin
    if (mgr_rsp_i.b_valid) begin
      assume (eb_drain.busy_q[mgr_rsp_i.b.id[MgrTrkW-1:0]]);
      assume (mgr_rsp_i.b.id[MgrIdW-1:MgrTrkW] ==
              eb_drain.trk_q[mgr_rsp_i.b.id[MgrTrkW-1:0]].pair);
    end
    if (mgr_rsp_i.r_valid) begin
      assume (eb_drain.u_rd.busy_q[mgr_rsp_i.r.id[MgrTrkW-1:0]]);
    end
  end

  // cycles that the bound does not count
  logic excluded;

  assign excluded = (mgr_req_o.aw_valid && !mgr_rsp_i.aw_ready) ||
      (mgr_req_o.w_valid && !mgr_rsp_i.w_ready) || (&eb_drain.busy_q) ||
      (pick_valid_o && !pick_ready_i);

  // the turn bound, summed over every other pair
  logic [NumPairs-1:0] granted;
  logic [NumPairs-1:0][WaitW-1:0] wait_q;
  logic [NumPairs-1:0][WaitW-1:0] bound;

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      granted[p] = (pick_valid_o && pick_ready_i && (pick_o == pair_t'(p))) ||
          (eb_drain.dwr_start && (eb_drain.dwr_pair == pair_t'(p)));
      bound[p] = WaitW'(BufLines * LineBeats + 16);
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
      if (!live || granted[p] || !(cand_valid_i[p] || dwr_valid_i[p])) begin
        wait_q[p] <= '0;
      end else if (!excluded) begin
        wait_q[p] <= wait_q[p] + 1'b1;
      end
    end
  end

  logic within_bound;

  always_comb begin
    within_bound = 1'b1;
    for (int p = 0; p < NumPairs; p++) begin
      if (wait_q[p] > bound[p]) within_bound = 1'b0;
    end
  end

  always_comb begin
    if (live) picked_within_bound : assert (within_bound);
  end

endmodule

bind eb_drain eb_grant_bound_props u_grant_bound_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .mgr_req_o   (mgr_req_o),
    .mgr_rsp_i   (mgr_rsp_i),
    .cfg_i       (cfg_i),
    .cand_valid_i(cand_valid_i),
    .cand_i      (cand_i),
    .dwr_valid_i (dwr_valid_i),
    .dwr_i       (dwr_i),
    .pick_valid_o(pick_valid_o),
    .pick_o      (pick_o),
    .pick_ready_i(pick_ready_i),
    .line_valid_i(line_valid_i),
    .line_i      (line_i),
    .free_valid_o(free_valid_o),
    .free_o      (free_o)
);
