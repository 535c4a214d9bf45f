// bound into eb_sbuf: a line leaves for the manager port only once its epoch has committed, at
// most once per allocation, and a committed line is not freed before it left; the proof cuts the
// lookup, gather, bank, fwd and atomic units and keeps the line states and the drain order
module eb_drain_once_props
  import eb_pkg::*;
  import eb_sbuf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic   [NumPairs-1:0] wr_valid_i,
    input sb_wr_t [NumPairs-1:0] wr_i,
    input logic   [NumPairs-1:0] wr_ready_o,
    input logic   [NumPairs-1:0] gather_valid_o,
    input epoch_t [NumPairs-1:0] gather_epoch_o,
    input logic   [NumPairs-1:0] commit_i,
    input epoch_t [NumPairs-1:0] commit_epoch_i,
    input logic   [NumPairs-1:0] discard_i,
    input logic   [NumPairs-1:0] drain_avail_o,
    input logic                  drain_pick_valid_i,
    input pair_t                 drain_pick_i,
    input logic                  drain_line_valid_o,
    input line_idx_t             drain_line,
    input logic                  drain_line_ready_i,
    input logic                  drain_free_valid_i,
    input line_idx_t             drain_free_i,
    input inj_cfg_t              inj_i
);

  typedef enum logic [1:0] {
    ShFree      = 2'd0,
    ShOpen      = 2'd1,
    ShCommitted = 2'd2,
    ShSent      = 2'd3
  } shadow_e;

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

  // the lines unit writes a new line one cycle after its allocation and takes commits and
  // discards a cycle after the ports
  line_idx_t alloc_line;
  logic      alloc_late_q;
  line_idx_t alloc_late_line_q;
  pair_t     alloc_late_pair_q;
  epoch_t    alloc_late_epoch_q;

  assign alloc_line = line_index(eb_sbuf.alloc_req.set, eb_sbuf.alloc_req.way);

  always_ff @(posedge clk_i) begin
    alloc_late_q       <= live && eb_sbuf.alloc_req.valid;
    alloc_late_line_q  <= alloc_line;
    alloc_late_pair_q  <= eb_sbuf.alloc_req.pair;
    alloc_late_epoch_q <= eb_sbuf.alloc_req.epoch;
  end

  // the cut lookup allocates only a free line that is not being written and never for a pair
  // in the cycle of its discard, and reports the same allocation to the order
  always_comb begin
    if (eb_sbuf.alloc_req.valid) begin
      assume (live);
      assume (eb_sbuf.lines[alloc_line].state == LnFree);
      assume (!pair_bit(discard_i, eb_sbuf.alloc_req.pair));
      assume (!(alloc_late_q && (alloc_late_line_q == alloc_line)));
      assume (int'(eb_sbuf.alloc_req.pair) < NumPairs);
    end
    assume (eb_sbuf.alloc_o.valid == eb_sbuf.alloc_req.valid);
    assume (eb_sbuf.alloc_o.pair == eb_sbuf.alloc_req.pair);
    assume (eb_sbuf.alloc_o.epoch == eb_sbuf.alloc_req.epoch);
    assume (!inj_i.arm);
  end

  // Epochs follow the epoch unit: a commit names the pair's oldest uncommitted epoch, which a
  // discard leaves, and a new line is of that epoch or the next, never of the one committing.
  epoch_t [NumPairs-1:0] base_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      base_q <= '0;
    end else begin
      for (int p = 0; p < NumPairs; p++) begin
        if (commit_i[p]) base_q[p] <= base_q[p] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      if (commit_i[p]) assume (commit_epoch_i[p] == base_q[p]);
      if (eb_sbuf.alloc_req.valid && (eb_sbuf.alloc_req.pair == pair_t'(p))) begin
        assume ((eb_sbuf.alloc_req.epoch == base_q[p]) ||
                (eb_sbuf.alloc_req.epoch == base_q[p] + 1'b1));
        assume (!(commit_i[p] && (eb_sbuf.alloc_req.epoch == base_q[p])));
      end
    end
  end

  // the cut banks grant only the drain read that was asked for
  always_comb begin
    assume ((eb_sbuf.drain_gnt & ~eb_sbuf.drain_req) == '0);
  end

  // the drain picks only a pair that offers a line
  always_comb begin
    if (drain_pick_valid_i) assume (pair_bit(drain_avail_o, drain_pick_i));
  end

  // the manager side frees only lines it was handed, one at a time
  logic [NumLines-1:0] handed_q;

  always_comb begin
    // the store buffer takes a write response a cycle after the port
    if (drain_free_valid_i) begin
      assume (live && handed_q[drain_free_i]);
      assume (!(eb_sbuf.drain_free_valid_q && (eb_sbuf.drain_free_q == drain_free_i)));
    end
  end

  // shadow state of every line, from allocation, commit, discard, hand-over and free
  shadow_e [NumLines-1:0] shadow_q;
  pair_t   [NumLines-1:0] owner_q;
  epoch_t  [NumLines-1:0] epoch_q;
  logic                   line_out;
  logic                   out_ok;
  logic                   free_ok;

  assign line_out = drain_line_valid_o && drain_line_ready_i;
  assign out_ok   = !line_out || (shadow_q[drain_line] == ShCommitted);
  assign free_ok  = !eb_sbuf.free_valid || (shadow_q[eb_sbuf.free_line] == ShSent);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow_q <= '{default: ShFree};
      handed_q <= '0;
    end else begin
      for (int l = 0; l < NumLines; l++) begin
        if ((shadow_q[l] == ShOpen) && pair_bit(eb_sbuf.commit_q, owner_q[l]) &&
            (eb_sbuf.commit_epoch_q[32'(owner_q[l]) % NumPairs] == epoch_q[l])) begin
          shadow_q[l] <= ShCommitted;
        end else if ((shadow_q[l] == ShOpen) && pair_bit(eb_sbuf.discard_q, owner_q[l])) begin
          shadow_q[l] <= ShFree;
        end
      end
      if (alloc_late_q) begin
        shadow_q[alloc_late_line_q] <= ShOpen;
        owner_q[alloc_late_line_q]  <= alloc_late_pair_q;
        epoch_q[alloc_late_line_q]  <= alloc_late_epoch_q;
      end
      if (line_out) begin
        shadow_q[drain_line] <= ShSent;
        handed_q[drain_line] <= 1'b1;
      end
      if (eb_sbuf.drain_free_valid_q) handed_q[eb_sbuf.drain_free_q] <= 1'b0;
      if (eb_sbuf.free_valid) shadow_q[eb_sbuf.free_line] <= ShFree;
    end
  end

  // induction aids: each line's state agrees with its shadow, and a line between its pick and
  // its hand-over sits in exactly one place of the drain pipeline
  logic [NumLines-1:0][3:0] occ;
  logic [NumLines-1:0] picked;
  logic lines_ok;

  always_comb begin
    for (int l = 0; l < NumLines; l++) begin
      picked[l] = eb_sbuf.u_order.s3_q.valid && (eb_sbuf.u_order.s3_q.line == line_idx_t'(l));
      occ[l] = 4'(picked[l]);
      for (int p = 0; p < NumPairs; p++) begin
        for (int i = 0; i < CandDepth; i++) begin
          if ((i < 32'(eb_sbuf.u_order.cq_cnt_q[p])) &&
              (eb_sbuf.u_order.cq_q[p][i].line == line_idx_t'(l))) begin
            occ[l] = occ[l] + 4'd1;
          end
        end
      end
      for (int i = 0; i < 2; i++) begin
        if ((i < 32'(eb_sbuf.pick_cnt_q)) && (eb_sbuf.pick_q[i].cand.line == line_idx_t'(l))) begin
          occ[l] = occ[l] + 4'd1;
        end
      end
      if (eb_sbuf.drain_rd_q && (eb_sbuf.drain_rd_ent_q.cand.line == line_idx_t'(l))) begin
        occ[l] = occ[l] + 4'd1;
      end
      for (int i = 0; i < 3; i++) begin
        if ((i < 32'(eb_sbuf.out_cnt_q)) && (eb_sbuf.out_q[i].line == line_idx_t'(l))) begin
          occ[l] = occ[l] + 4'd1;
        end
      end
    end
  end

  always_comb begin
    lines_ok = (32'(eb_sbuf.pick_cnt_q) <= 2) && (32'(eb_sbuf.out_cnt_q) <= 3);
    for (int p = 0; p < NumPairs; p++) begin
      if (32'(eb_sbuf.u_order.cq_cnt_q[p]) > CandDepth) lines_ok = 1'b0;
    end
    for (int l = 0; l < NumLines; l++) begin
      line_state_e state;
      state = eb_sbuf.lines[l].state;
      unique case (shadow_q[l])
        ShFree: if (state != LnFree) lines_ok = 1'b0;
        ShOpen: begin
          if (state != LnOpen) lines_ok = 1'b0;
          if ((eb_sbuf.lines[l].owner != owner_q[l]) || (eb_sbuf.lines[l].parity != epoch_q[l][0])) begin
            lines_ok = 1'b0;
          end
        end
        ShCommitted: begin
          // a line in the third search stage is marked in that cycle
          if (!(((state == LnCommitted) && (occ[l] == '0)) ||
                ((state == LnCommitted) && (occ[l] == 4'd1) && picked[l]) ||
                ((state == LnDrain) && (occ[l] == 4'd1) && !picked[l]))) begin
            lines_ok = 1'b0;
          end
        end
        default: begin
          if (!(((state == LnDrain) && (occ[l] == '0)) || (state == LnReleased) ||
                (state == LnFreeing))) begin
            lines_ok = 1'b0;
          end
        end
      endcase
      if (handed_q[l] != ((shadow_q[l] == ShSent) && (state == LnDrain))) lines_ok = 1'b0;
      if ((occ[l] != '0) && (shadow_q[l] != ShCommitted)) lines_ok = 1'b0;
    end
  end

  always_comb begin
    if (live) begin
      line_states_agree : assert (lines_ok);
      drain_after_commit_once : assert (out_ok);
      free_after_drain : assert (free_ok);
    end
  end

endmodule

bind eb_sbuf eb_drain_once_props u_drain_once_props (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .wr_valid_i        (wr_valid_i),
    .wr_i              (wr_i),
    .wr_ready_o        (wr_ready_o),
    .gather_valid_o    (gather_valid_o),
    .gather_epoch_o    (gather_epoch_o),
    .commit_i          (commit_i),
    .commit_epoch_i    (commit_epoch_i),
    .discard_i         (discard_i),
    .drain_avail_o     (drain_avail_o),
    .drain_pick_valid_i(drain_pick_valid_i),
    .drain_pick_i      (drain_pick_i),
    .drain_line_valid_o(drain_line_valid_o),
    .drain_line        (drain_line_o.line),
    .drain_line_ready_i(drain_line_ready_i),
    .drain_free_valid_i(drain_free_valid_i),
    .drain_free_i      (drain_free_i),
    .inj_i             (inj_i)
);
