// bound into eb_quota: while a pair is starved no line is borrowed, every pair holding borrowed
// lines is asked to close its epoch, and each line it returns pays back a borrowed one
module eb_resv_return_props
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pair_cfg_t  [NumPairs-1:0] cfg_i,
    input logic       [NumPairs-1:0] active_i,
    input logic       [NumPairs-1:0] refuse_i,
    input refuse_e    [NumPairs-1:0] refuse_reason_i,
    input alloc_evt_t                alloc_i,
    input free_evt_t                 free_i,
    input logic       [NumPairs-1:0] discard_i,
    input logic       [NumPairs-1:0] reclaim_close_o
);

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

  // configuration and the set of active pairs stay
  pair_cfg_t [NumPairs-1:0] cfg_q;
  logic [NumPairs-1:0] active_q;

  always_ff @(posedge clk_i) begin
    cfg_q    <= cfg_i;
    active_q <= active_i;
  end

  always_comb begin
    if (started_q) begin
      assume (cfg_i == cfg_q);
      assume (active_i == active_q);
    end
  end

  // the store buffer allocates only where its registered copy of the permission allows, for at
  // most two open epochs of a pair, and frees only committed lines
  always_comb begin
    if (alloc_i.valid) assume (live && eb_quota.may_alloc[alloc_i.pair]);
    assume (eb_quota.alloc_no_slot == '0);
    for (int p = 0; p < NumPairs; p++) begin
      if (free_i.valid && (free_i.pair == pair_t'(p))) begin
        assume (live && ((eb_quota.committed_q[p] + eb_quota.moved[p] +
                          line_cnt_t'(eb_quota.alloc_to_committed[p])) != '0));
      end
    end
  end

  logic any_starved;

  assign any_starved = |eb_quota.starved_q;

  // one cycle of history
  line_cnt_t [NumPairs-1:0] borrowed_prev_q;
  logic starved_prev_q;
  logic [NumPairs-1:0] returned_prev_q;

  always_ff @(posedge clk_i) begin
    borrowed_prev_q <= eb_quota.borrowed_q;
    starved_prev_q  <= live && any_starved;
    for (int p = 0; p < NumPairs; p++) begin
      returned_prev_q[p] <= live && ((free_i.valid && (free_i.pair == pair_t'(p))) ||
                                     (eb_quota.dropped[p] != '0));
    end
  end

  logic no_new_borrow;
  logic reclaim_ok;
  logic paid_back;

  always_comb begin
    no_new_borrow = 1'b1;
    reclaim_ok = 1'b1;
    paid_back = 1'b1;
    for (int p = 0; p < NumPairs; p++) begin
      // while a pair is starved no pair borrows a further line
      if (starved_prev_q && (eb_quota.borrowed_q[p] > borrowed_prev_q[p])) no_new_borrow = 1'b0;
      // every pair that holds borrowed lines is asked to close its epoch
      if (any_starved && (eb_quota.borrowed_q[p] != '0) && !reclaim_close_o[p]) reclaim_ok = 1'b0;
      // a free, or a discard that drops lines, pays back a borrowed line first
      if (starved_prev_q && returned_prev_q[p] && (borrowed_prev_q[p] != '0) &&
          (eb_quota.borrowed_q[p] >= borrowed_prev_q[p])) begin
        paid_back = 1'b0;
      end
    end
  end

  // induction aids: the unit's counts stay consistent
  logic counts_ok;

  always_comb begin
    int unsigned total;
    total = 0;
    counts_ok = 1'b1;
    for (int p = 0; p < NumPairs; p++) begin
      total += 32'(eb_quota.count_q[p]);
      if (eb_quota.count_q[p] != eb_quota.committed_q[p] + eb_quota.open_total_q[p])
        counts_ok = 1'b0;
      if (eb_quota.open_total_q[p] != eb_quota.open_cnt_q[p][0] + eb_quota.open_cnt_q[p][1]) begin
        counts_ok = 1'b0;
      end
      if ((eb_quota.open_cnt_q[p][0] != '0) && (eb_quota.open_cnt_q[p][1] != '0) &&
          (eb_quota.open_epoch_q[p][0] == eb_quota.open_epoch_q[p][1])) begin
        counts_ok = 1'b0;
      end
      if (eb_quota.borrowed_q[p] > eb_quota.count_q[p]) counts_ok = 1'b0;
      if (eb_quota.committed_q[p] > eb_quota.count_q[p]) counts_ok = 1'b0;
      if (eb_quota.open_total_q[p] > eb_quota.count_q[p]) counts_ok = 1'b0;
      if (eb_quota.open_cnt_q[p][0] > eb_quota.open_total_q[p]) counts_ok = 1'b0;
    end
    if (total > NumLines) counts_ok = 1'b0;
  end

  // reachability: a set-full refusal starves pair 0 while pair 1 holds borrowed lines
  logic set_full_prev_q;
  logic starved0_prev_q;

  always_ff @(posedge clk_i) begin
    set_full_prev_q <= live && refuse_i[0] && (refuse_reason_i[0] == RefuseSetFull);
    starved0_prev_q <= eb_quota.starved_q[0];
  end

  logic starved_by_refusal;

  assign starved_by_refusal = set_full_prev_q && !starved0_prev_q && eb_quota.starved_q[0] &&
      (eb_quota.borrowed_q[1] != '0);

  always_comb begin
    if (live) starved_by_set_full : cover (starved_by_refusal);
  end

  always_comb begin
    if (live) begin
      counts_consistent : assert (counts_ok);
      no_borrow_while_starved : assert (no_new_borrow);
      borrowers_closed : assert (reclaim_ok);
      returns_pay_back : assert (paid_back);
    end
  end

endmodule

bind eb_quota eb_resv_return_props u_resv_return_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg_i          (cfg_i),
    .active_i       (active_i),
    .refuse_i       (refuse_i),
    .refuse_reason_i(refuse_reason_i),
    .alloc_i        (alloc_i),
    .free_i         (free_i),
    .discard_i      (discard_i),
    .reclaim_close_o(reclaim_close_o)
);
