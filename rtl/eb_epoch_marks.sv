module eb_epoch_marks
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic   [1:0]      marker_i,
    input count_t [1:0]      count_i,
    input logic   [1:0][1:0] ahead_i,
    input logic   [1:0]      issued_i,
    input logic   [1:0]      seen_i,
    input count_t [1:0]      mark_cnt_i,
    input logic   [1:0]      cnt_ok_i,
    input logic              commit_i,
    input count_t            lim_a_i,
    input count_t            lim_b_i,
    input logic              close_req_i,
    input logic              running_i,
    input logic              restart_i,
    input logic              detect_i,
    input count_t [1:0]      limit_i,

    // marker slots after this cycle
    output logic   [1:0] seen_o,
    output count_t [1:0] mark_cnt_o,
    output logic   [1:0] cnt_ok_o,
    output logic         marker_bad_o,

    // early end at wfi
    output logic   early_we_o,
    output logic   early_partner_o,
    output logic   early_role_o,
    output count_t early_count_o,

    // a core past its limit in its oldest open epoch
    output logic over_o,
    output logic restart_prev_o
);

  localparam int unsigned NumRoles = 2;
  localparam int unsigned Main = 0;
  localparam int unsigned Chk = 1;

  // the core decides an early end on the close request of the cycle before its marker, which
  // reaches this unit a cycle after the core sent it
  logic                close_prev_q;
  logic                close_seen_q;
  logic                restart_prev_q;
  logic [NumRoles-1:0] over_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_prev_q <= 1'b0;
      close_seen_q <= 1'b0;
      restart_prev_q <= 1'b0;
      over_q <= '0;
    end else begin
      close_prev_q   <= close_req_i;
      close_seen_q   <= close_prev_q;
      restart_prev_q <= restart_i;
      for (int r = 0; r < NumRoles; r++) begin
        over_q[r] <= running_i && !restart_i && !restart_prev_q && !detect_i
            && (ahead_i[r] == 2'd0) && issued_i[r] && !marker_i[r] && (count_i[r] > limit_i[r]);
      end
    end
  end

  assign over_o = |over_q;
  assign restart_prev_o = restart_prev_q;

  // marker view after a commit in the same cycle
  logic   [NumRoles-1:0][1:0] ahead_s;
  logic   [         1:0]      seen_s;
  count_t [         1:0]      mark_cnt_s;
  logic   [         1:0]      cnt_ok_s;

  // count compares against both choices of a commit in this cycle, so the commit decision
  // only selects among their results
  logic   [NumRoles-1:0]      off_lim_a;
  logic   [NumRoles-1:0]      off_lim_b;
  logic   [NumRoles-1:0]      below_lim_a;
  logic   [NumRoles-1:0]      below_lim_b;
  logic   [NumRoles-1:0]      at_mark_a;
  logic   [NumRoles-1:0]      at_mark_b;
  logic                       counts_equal;
  logic                       chk_le_main;
  logic                       main_le_chk;

  always_comb begin
    for (int r = 0; r < NumRoles; r++) begin
      off_lim_a[r]   = count_i[r] != lim_a_i;
      off_lim_b[r]   = count_i[r] != lim_b_i;
      below_lim_a[r] = count_i[r] < lim_a_i;
      below_lim_b[r] = count_i[r] < lim_b_i;
      at_mark_a[r]   = count_i[r] == mark_cnt_i[0];
      at_mark_b[r]   = count_i[r] == mark_cnt_i[1];
    end
    counts_equal = count_i[Main] == count_i[Chk];
    chk_le_main  = count_i[Chk] <= count_i[Main];
    main_le_chk  = count_i[Main] <= count_i[Chk];
  end

  always_comb begin
    for (int r = 0; r < NumRoles; r++) begin
      ahead_s[r] = commit_i ? ahead_i[r] - 1'b1 : ahead_i[r];
    end
    seen_s = commit_i ? {1'b0, seen_i[1]} : seen_i;
    mark_cnt_s = commit_i ? {mark_cnt_i[1], mark_cnt_i[1]} : mark_cnt_i;
    cnt_ok_s = commit_i ? {1'b0, cnt_ok_i[1]} : cnt_ok_i;

    seen_o = seen_s;
    mark_cnt_o = mark_cnt_s;
    cnt_ok_o = cnt_ok_s;
    // a second marker before a new limit can only come from an upset core
    marker_bad_o = |(marker_i & ~issued_i);
    early_we_o = 1'b0;
    early_partner_o = 1'b0;
    early_role_o = 1'b0;
    early_count_o = '0;

    for (int s = 0; s < 2; s++) begin
      logic   [NumRoles-1:0] hit;
      logic                  role;
      count_t                mark_count;
      logic                  mark_equal;
      logic                  mark_off_limit;
      logic                  mark_below_limit;
      logic                  partner_behind;
      for (int r = 0; r < NumRoles; r++) begin
        hit[r] = marker_i[r] && (ahead_s[r] == 2'(s));
      end
      role = hit[Chk] && !hit[Main];
      mark_count = count_i[role];
      mark_equal = (commit_i || (s == 1)) ? at_mark_b[role] : at_mark_a[role];
      mark_off_limit = commit_i ? off_lim_b[role] : off_lim_a[role];
      mark_below_limit = commit_i ? below_lim_b[role] : below_lim_a[role];
      partner_behind = role ? main_le_chk : chk_le_main;

      if (&hit) begin
        seen_o[s] = 1'b1;
        mark_cnt_o[s] = count_i[Main];
        cnt_ok_o[s] = counts_equal;
        marker_bad_o = marker_bad_o || !counts_equal;
      end else if (|hit) begin
        if (!seen_s[s]) begin
          seen_o[s] = 1'b1;
          mark_cnt_o[s] = mark_count;
        end else begin
          cnt_ok_o[s]  = mark_equal;
          marker_bad_o = marker_bad_o || !mark_equal;
        end
      end

      // an early end at wfi becomes the limit of the partner. Without a close request, above
      // the limit or with the partner past that count the end is an upset, so the limit is kept
      // and the marker counts or the epochs of the writes in between will differ.
      if ((s == 0) && (|hit) && !seen_s[0] && mark_off_limit && mark_below_limit && close_seen_q
          && ((&hit) || partner_behind)) begin
        early_we_o = 1'b1;
        early_role_o = role;
        early_count_o = mark_count;
        early_partner_o = !hit[!role] && (ahead_s[!role] == 2'd0) && issued_i[!role];
      end
    end
  end

endmodule
