`include "eb_assert.svh"

module eb_io_hold
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // accepted device write beats
    input  logic                      push_i,
    input  io_hold_t                  push_beat_i,
    output logic     [IoHoldCntW-1:0] free_o,

    // epoch events
    input  epoch_view_t view_i,
    input  logic        discard_i,
    input  epoch_t      epoch_i,
    input  epoch_t      oldest_i,
    output logic        has_open_o,

    // release towards the manager port
    input  line_cnt_t undrained_i,
    output logic      dwr_valid_o,
    output mwr_req_t  dwr_o,
    input  logic      dwr_ready_i,
    input  logic      dwr_rsp_valid_i,
    input  mwr_rsp_t  dwr_rsp_i,
    output logic      idle_o,

    // ordinary stores that follow a device write hold back their epoch's commit
    input  logic   store_i,
    input  epoch_t store_epoch_i,
    output logic   commit_defer_o
);

  typedef logic [IoHoldIdxW-1:0] ptr_t;
  typedef logic [IoHoldCntW-1:0] cnt_t;
  typedef logic [IoHoldBeats-1:0] mask_t;

  // a held write lies inside one line, so only the low bits of its burst length are kept
  typedef struct packed {
    addr_t      addr;
    beat_idx_t  len;
    logic [2:0] size;
    axi_burst_e burst;
    data_t      data;
    strb_t      strb;
    logic       last;
    epoch_t     epoch;
  } hold_beat_t;

  hold_beat_t [IoHoldBeats-1:0] beat_q;
  mask_t valid_q;
  mask_t rel_q;
  ptr_t head_q;
  ptr_t tail_q;
  cnt_t cnt_q;
  cnt_t rel_cnt_q;
  logic started_q;
  logic offer_q;
  logic wait_b_q;
  trk_t tag_q;

  // releases at commit and drops at discard
  mask_t rel_now;
  cnt_t rel_add;
  mask_t drop;

  always_comb begin
    rel_now = '0;
    for (int k = 0; k < IoHoldBeats; k++) begin
      rel_now[k] = view_i.commit && valid_q[k] && !rel_q[k] &&
                   (beat_q[k].epoch == view_i.commit_epoch);
    end
    drop = discard_i ? (valid_q & ~(rel_q | rel_now)) : '0;
  end

  eb_popcount #(
      .Width(IoHoldBeats)
  ) u_rel_count (
      .vec_i  (rel_now),
      .count_o(rel_add)
  );

  // issue, one write at a time, each after the b of the one before
  logic head_ok;
  logic fire;

  // a release comes with the commit, whose lines the store buffer counts one cycle later
  logic commit_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_seen_q <= 1'b0;
    end else begin
      commit_seen_q <= view_i.commit;
    end
  end

  assign head_ok = valid_q[head_q] && rel_q[head_q] && !wait_b_q &&
                   (started_q || offer_q || ((undrained_i == '0) && !commit_seen_q));
  assign dwr_valid_o = head_ok;
  assign fire = dwr_valid_o && dwr_ready_i;

  always_comb begin
    dwr_o.addr  = beat_q[head_q].addr;
    dwr_o.len   = 8'(beat_q[head_q].len);
    dwr_o.size  = beat_q[head_q].size;
    dwr_o.burst = beat_q[head_q].burst;
    dwr_o.data  = beat_q[head_q].data;
    dwr_o.strb  = beat_q[head_q].strb;
    dwr_o.last  = beat_q[head_q].last;
    dwr_o.tag   = tag_q;
  end

  logic b_in;
  assign b_in = wait_b_q && dwr_rsp_valid_i && (dwr_rsp_i.tag == tag_q);

  // queue state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      rel_q     <= '0;
      head_q    <= '0;
      tail_q    <= '0;
      cnt_q     <= '0;
      rel_cnt_q <= '0;
      started_q <= 1'b0;
      offer_q   <= 1'b0;
      wait_b_q  <= 1'b0;
      tag_q     <= '0;
    end else begin
      mask_t valid_n;
      mask_t rel_n;
      cnt_t  cnt_n;
      cnt_t  rel_cnt_n;
      offer_q <= dwr_valid_o && !dwr_ready_i;
      valid_n   = valid_q;
      rel_n     = rel_q | rel_now;
      cnt_n     = cnt_q;
      rel_cnt_n = rel_cnt_q + rel_add;

      if (fire) begin
        valid_n[head_q] = 1'b0;
        rel_n[head_q] = 1'b0;
        cnt_n = cnt_n - 1'b1;
        rel_cnt_n = rel_cnt_n - 1'b1;
        head_q <= head_q + 1'b1;
        started_q <= !dwr_o.last;
        if (dwr_o.last) begin
          wait_b_q <= 1'b1;
        end
      end
      if (b_in) begin
        wait_b_q <= 1'b0;
        tag_q <= tag_q + 1'b1;
      end

      // a discard keeps the released head and drops the unreleased tail
      if (discard_i) begin
        valid_n = valid_n & ~drop;
        cnt_n   = rel_cnt_n;
        tail_q <= (fire ? head_q + 1'b1 : head_q) + ptr_t'(rel_cnt_n);
      end else if (push_i) begin
        valid_n[tail_q] = 1'b1;
        rel_n[tail_q] = 1'b0;
        cnt_n = cnt_n + 1'b1;
        tail_q <= tail_q + 1'b1;
      end

      valid_q   <= valid_n;
      rel_q     <= rel_n;
      cnt_q     <= cnt_n;
      rel_cnt_q <= rel_cnt_n;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i && !discard_i) begin
      beat_q[tail_q].addr  <= push_beat_i.addr;
      beat_q[tail_q].len   <= push_beat_i.len[BeatIdxW-1:0];
      beat_q[tail_q].size  <= push_beat_i.size;
      beat_q[tail_q].burst <= push_beat_i.burst;
      beat_q[tail_q].data  <= push_beat_i.data;
      beat_q[tail_q].strb  <= push_beat_i.strb;
      beat_q[tail_q].last  <= push_beat_i.last;
      beat_q[tail_q].epoch <= push_beat_i.epoch;
    end
  end

  assign free_o = cnt_t'(IoHoldBeats) - cnt_q;
  assign idle_o = (cnt_q == '0) && !wait_b_q;

  always_comb begin
    has_open_o = 1'b0;
    for (int k = 0; k < IoHoldBeats; k++) begin
      if (valid_q[k] && !rel_q[k] && (beat_q[k].epoch == epoch_i)) begin
        has_open_o = 1'b1;
      end
    end
  end

  // commit deferral, one slot per uncommitted epoch, chosen by the low epoch bit
  logic   [1:0] slot_valid_q;
  epoch_t [1:0] slot_epoch_q;
  mask_t  [1:0] slot_mask_q;
  logic   [1:0] slot_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_epoch_q <= '0;
      slot_mask_q  <= '0;
      slot_b_q     <= '0;
    end else if (discard_i) begin
      slot_valid_q <= '0;
      slot_mask_q  <= '0;
      slot_b_q     <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        logic  popped;
        mask_t mask_n;
        logic  b_n;
        popped = fire && slot_mask_q[s][head_q];
        mask_n = slot_mask_q[s];
        b_n = slot_b_q[s];
        if (fire) begin
          mask_n[head_q] = 1'b0;
        end
        if (popped) begin
          b_n = 1'b1;
        end else if (b_in) begin
          b_n = 1'b0;
        end

        // a store of another epoch than the waiting writes waits for all of them
        if (store_i && (store_epoch_i[0] == 1'(s))) begin
          for (int k = 0; k < IoHoldBeats; k++) begin
            if (valid_q[k] && (beat_q[k].epoch != store_epoch_i) && !(fire && (ptr_t'(k) == head_q))) begin
              mask_n[k] = 1'b1;
            end
          end
          b_n = b_n || (wait_b_q && !b_in) || started_q || fire;
          slot_valid_q[s] <= 1'b1;
          slot_epoch_q[s] <= store_epoch_i;
        end else if (view_i.commit && slot_valid_q[s] && (slot_epoch_q[s] == view_i.commit_epoch)) begin
          slot_valid_q[s] <= 1'b0;
          mask_n = '0;
          b_n = 1'b0;
        end
        slot_mask_q[s] <= mask_n;
        slot_b_q[s] <= b_n;
      end
    end
  end

  always_comb begin
    commit_defer_o = 1'b0;
    for (int s = 0; s < 2; s++) begin
      if (slot_valid_q[s] && (slot_epoch_q[s] == oldest_i) && ((|slot_mask_q[s]) || slot_b_q[s])) begin
        commit_defer_o = 1'b1;
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // only the commit event of the view, the tag of a write answer and the low bits of a burst
  // length are used
  logic unused;
  // verilator lint_on UNUSEDSIGNAL
  assign unused = ^{view_i, dwr_rsp_i.resp, push_beat_i.len[7:BeatIdxW]};

  `EB_ASSERT(HeldInLine, push_i |-> 32'(push_beat_i.len) < BeatsPerLine)
  `EB_ASSERT(PushRoom, push_i |-> (cnt_q != cnt_t'(IoHoldBeats)) || discard_i)
  `EB_ASSERT(CountMatches, $countones(valid_q) == 32'(cnt_q))
  `EB_ASSERT(ReleasedPrefix, $countones(rel_q) == 32'(rel_cnt_q))
  `EB_ASSERT(DwrHeld, dwr_valid_o && !dwr_ready_i |=> dwr_valid_o && $stable(dwr_o))
  `EB_ASSERT(BOnlyWaited, dwr_rsp_valid_i |-> wait_b_q && (dwr_rsp_i.tag == tag_q))
  `EB_ASSERT(NoBeatWhileWaiting, wait_b_q |-> !dwr_valid_o)

endmodule
