// bound into eb_sbuf: a line leaves for the manager port only once its epoch has committed, at
// most once per allocation, and a committed line is neither freed nor reused before it left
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
    input drain_line_t           drain_line_o,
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

  // write beats keep valid and payload until accepted
  logic   [NumPairs-1:0] wr_wait_q;
  sb_wr_t [NumPairs-1:0] wr_held_q;

  always_ff @(posedge clk_i) begin
    wr_wait_q <= rst_ni ? (wr_valid_i & ~wr_ready_o) : '0;
    wr_held_q <= wr_i;
  end

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      if (started_q && wr_wait_q[p]) begin
        assume (wr_valid_i[p]);
        assume (wr_i[p] == wr_held_q[p]);
      end
    end
  end

  // an epoch commits once its last store was accepted and its gather register is written
  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      if (commit_i[p]) begin
        assume (!(wr_valid_i[p] && (wr_i[p].epoch == commit_epoch_i[p])));
        assume (!(gather_valid_o[p] && (gather_epoch_o[p] == commit_epoch_i[p])));
      end
    end
    assume (!inj_i.arm);
  end

  // the drain picks only a pair that offers a line
  always_comb begin
    if (drain_pick_valid_i) assume (pair_bit(drain_avail_o, drain_pick_i));
  end

  // the manager side frees only lines it was handed, one at a time
  logic [NumLines-1:0] handed_q;

  always_comb begin
    if (drain_free_valid_i) assume (live && handed_q[drain_free_i]);
  end

  // shadow state of every line, from allocation, commit, discard, hand-over and free
  shadow_e [NumLines-1:0] shadow_q;
  pair_t   [NumLines-1:0] owner_q;
  epoch_t  [NumLines-1:0] epoch_q;
  logic                   line_out;
  logic                   alloc_ok;
  logic                   out_ok;
  logic                   free_ok;
  line_idx_t              alloc_line;

  assign line_out   = drain_line_valid_o && drain_line_ready_i;
  assign alloc_line = line_index(eb_sbuf.alloc_req.set, eb_sbuf.alloc_req.way);

  assign alloc_ok = !eb_sbuf.alloc_req.valid || (shadow_q[alloc_line] == ShFree);
  assign out_ok   = !line_out || (shadow_q[drain_line_o.line] == ShCommitted);
  assign free_ok  = !eb_sbuf.free_valid || (shadow_q[eb_sbuf.free_line] == ShSent);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow_q <= '{default: ShFree};
      handed_q <= '0;
    end else begin
      for (int l = 0; l < NumLines; l++) begin
        if ((shadow_q[l] == ShOpen) && pair_bit(commit_i, owner_q[l]) &&
            (commit_epoch_i[32'(owner_q[l]) % NumPairs] == epoch_q[l])) begin
          shadow_q[l] <= ShCommitted;
        end else if ((shadow_q[l] == ShOpen) && pair_bit(discard_i, owner_q[l])) begin
          shadow_q[l] <= ShFree;
        end
      end
      if (eb_sbuf.alloc_req.valid) begin
        shadow_q[alloc_line] <= ShOpen;
        owner_q[alloc_line]  <= eb_sbuf.alloc_req.pair;
        epoch_q[alloc_line]  <= eb_sbuf.alloc_req.epoch;
      end
      if (line_out) begin
        shadow_q[drain_line_o.line] <= ShSent;
        handed_q[drain_line_o.line] <= 1'b1;
      end
      if (drain_free_valid_i) handed_q[drain_free_i] <= 1'b0;
      if (eb_sbuf.free_valid) shadow_q[eb_sbuf.free_line] <= ShFree;
    end
  end

  always_comb begin
    if (live) begin
      alloc_into_free : assert (alloc_ok);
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
    .drain_line_o      (drain_line_o),
    .drain_line_ready_i(drain_line_ready_i),
    .drain_free_valid_i(drain_free_valid_i),
    .drain_free_i      (drain_free_i),
    .inj_i             (inj_i)
);
