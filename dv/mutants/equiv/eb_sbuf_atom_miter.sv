module eb_sbuf_atom_miter
  import eb_pkg::*;
  import eb_sbuf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       [NumPairs-1:0] lock_req_i,
    input line_addr_t [NumPairs-1:0] lock_line_i,
    input logic       [NumPairs-1:0] lock_release_i,
    input logic       [NumPairs-1:0] res_set_i,
    input line_addr_t [NumPairs-1:0] res_line_i,
    input logic       [NumPairs-1:0] res_clear_i,
    input tag_rd_t    [ NumWays-1:0] tag_i,
    input line_t      [ NumWays-1:0] state_i,
    input alloc_req_t                alloc_i,
    input logic       [NumPairs-1:0] commit_i,
    input epoch_t     [NumPairs-1:0] commit_epoch_i,
    input alloc_req_t                late_alloc_i,
    input logic       [NumPairs-1:0] late_commit_i,
    input epoch_t     [NumPairs-1:0] late_epoch_i,
    input logic       [NumPairs-1:0] late_discard_i
);

  typedef struct packed {
    logic [NumPairs-1:0]       lock_held;
    logic [NumPairs-1:0]       res_valid;
    line_addr_t [NumPairs-1:0] res_line;
    logic                      tag_req;
    set_t                      tag_set;
    logic                      state_re;
    set_t                      state_set;
    logic [NumPairs-1:0]       commit_defer;
  } atom_out_t;

  atom_out_t design_out;
  atom_out_t mutant_out;

  eb_sbuf_atom u_design (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lock_req_i    (lock_req_i),
      .lock_line_i   (lock_line_i),
      .lock_release_i(lock_release_i),
      .lock_held_o   (design_out.lock_held),
      .res_set_i     (res_set_i),
      .res_line_i    (res_line_i),
      .res_clear_i   (res_clear_i),
      .res_valid_o   (design_out.res_valid),
      .res_line_o    (design_out.res_line),
      .tag_req_o     (design_out.tag_req),
      .tag_set_o     (design_out.tag_set),
      .tag_i         (tag_i),
      .state_re_o    (design_out.state_re),
      .state_set_o   (design_out.state_set),
      .state_i       (state_i),
      .alloc_i       (alloc_i),
      .commit_i      (commit_i),
      .commit_epoch_i(commit_epoch_i),
      .late_alloc_i  (late_alloc_i),
      .late_commit_i (late_commit_i),
      .late_epoch_i  (late_epoch_i),
      .late_discard_i(late_discard_i),
      .commit_defer_o(design_out.commit_defer)
  );

  eb_sbuf_atom_mutant u_mutant (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lock_req_i    (lock_req_i),
      .lock_line_i   (lock_line_i),
      .lock_release_i(lock_release_i),
      .lock_held_o   (mutant_out.lock_held),
      .res_set_i     (res_set_i),
      .res_line_i    (res_line_i),
      .res_clear_i   (res_clear_i),
      .res_valid_o   (mutant_out.res_valid),
      .res_line_o    (mutant_out.res_line),
      .tag_req_o     (mutant_out.tag_req),
      .tag_set_o     (mutant_out.tag_set),
      .tag_i         (tag_i),
      .state_re_o    (mutant_out.state_re),
      .state_set_o   (mutant_out.state_set),
      .state_i       (state_i),
      .alloc_i       (alloc_i),
      .commit_i      (commit_i),
      .commit_epoch_i(commit_epoch_i),
      .late_alloc_i  (late_alloc_i),
      .late_commit_i (late_commit_i),
      .late_epoch_i  (late_epoch_i),
      .late_discard_i(late_discard_i),
      .commit_defer_o(mutant_out.commit_defer)
  );

  // both copies start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // a reservation's line is only defined while its valid flag is high
  logic outputs_equal;

  assign outputs_equal = (design_out.lock_held == mutant_out.lock_held) &&
      (design_out.res_valid == mutant_out.res_valid) &&
      (design_out.tag_req == mutant_out.tag_req) && (design_out.tag_set == mutant_out.tag_set) &&
      (design_out.state_re == mutant_out.state_re) &&
      (design_out.state_set == mutant_out.state_set) &&
      (design_out.commit_defer == mutant_out.commit_defer);

  logic line_equal;

  always_comb begin
    line_equal = 1'b1;
    for (int p = 0; p < NumPairs; p++) begin
      if (design_out.res_valid[p] && design_out.res_line[p] != mutant_out.res_line[p]) begin
        line_equal = 1'b0;
      end
    end
  end

  outputs_match :
  assert property (@(posedge clk_i) outputs_equal);
  line_match :
  assert property (@(posedge clk_i) line_equal);

  // the copies hold the same state, except the line of a reservation that is not valid; these
  // make the proof inductive
  logic state_equal;

  assign state_equal = (u_design.held_q == u_mutant.held_q) &&
      (u_design.line_q == u_mutant.line_q) && (u_design.ptr_q == u_mutant.ptr_q) &&
      (u_design.res_q == u_mutant.res_q) && (u_design.watch_q == u_mutant.watch_q) &&
      (u_design.alloc_q == u_mutant.alloc_q) && (u_design.alloc_late_q == u_mutant.alloc_late_q) &&
      (u_design.read_q == u_mutant.read_q) && (u_design.read_watch_q == u_mutant.read_watch_q) &&
      (u_design.read_line_q == u_mutant.read_line_q) && (u_design.defer_q == u_mutant.defer_q);

  logic reservation_equal;

  always_comb begin
    reservation_equal = 1'b1;
    for (int p = 0; p < NumPairs; p++) begin
      if (u_design.res_q[p] && u_design.res_line_q[p] != u_mutant.res_line_q[p]) begin
        reservation_equal = 1'b0;
      end
    end
  end

  state_match :
  assert property (@(posedge clk_i) state_equal);
  reservation_match :
  assert property (@(posedge clk_i) reservation_equal);

endmodule
