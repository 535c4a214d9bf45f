`include "eb_assert.svh"

module eb_sbuf_lookup_held
  import eb_pkg::*;
  import eb_sbuf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // head requests of this cycle and their copies in the boundary register
    input logic       [NumPairs-1:0] head_valid_i,
    input sb_head_t   [NumPairs-1:0] head_i,
    input logic       [NumPairs-1:0] wr_valid_i,
    input line_addr_t [NumPairs-1:0] wr_line_i,
    input epoch_t     [NumPairs-1:0] wr_epoch_i,
    input logic       [NumPairs-1:0] wr_quiet_i,

    input logic      [NumPairs-1:0] room_i,
    input logic      [NumPairs-1:0] steady_i,
    input logic      [NumPairs-1:0] perm_i,
    input logic      [NumPairs-1:0] beat_last_i,
    input disc_cnt_t [NumPairs-1:0] disc_cnt_i,
    input logic      [NumPairs-1:0] discard_i,
    input logic      [NumPairs-1:0] late_discard_i,
    input logic      [NumPairs-1:0] may_alloc_i,
    input logic      [NumPairs-1:0] may_alloc_next_i,

    // demand lookups
    input logic  [NumPairs-1:0] inflight_i,
    input logic  [NumPairs-1:0] refused_i,
    input logic  [NumPairs-1:0] wait_req_i,
    input logic                 wait_valid_i,
    input pair_t                wait_pair_i,
    input logic                 convert_i,
    input pair_t                convert_pair_i,

    // the lookup deciding now, the one applied now, and their events
    // verilator lint_off UNUSEDSIGNAL
    input lk_dec_t                next_i,
    input lk_dec_t                dec_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                   dec_fresh_i,
    input logic    [NumPairs-1:0] dec_take_i,
    input logic                   alloc_valid_i,
    input set_t                   alloc_set_i,
    input logic                   front_valid_i,
    input set_t                   front_set_i,
    input logic                   free_valid_i,
    input set_t                   free_set_i,
    input logic                   free_next_i,
    input set_t                   free_next_set_i,
    input logic                   global_change_i,
    input logic                   port_epoch_event_i,

    // the terms above as if no commit or discard arrived at the ports
    input logic [NumPairs-1:0] wait_req_quiet_i,
    input logic                alloc_quiet_valid_i,
    input set_t                alloc_quiet_set_i,
    input logic                front_quiet_valid_i,
    input set_t                front_quiet_set_i,
    input logic                next_dirty_quiet_i,

    // lookahead reads, in cycles that no demand wants
    input  logic                   ahead_slot_i,
    output logic                   ahead_valid_o,
    output lk_req_t                ahead_o,
    output logic    [NumPairs-1:0] ahead_wait_o,
    output logic    [NumPairs-1:0] hold_valid_o,
    output logic    [NumPairs-1:0] hold_wait_o,
    output logic    [NumPairs-1:0] ahead_wait_quiet_o,
    output logic    [NumPairs-1:0] hold_wait_quiet_o,

    // held results taken
    output logic       [NumPairs-1:0] take_ready_o,
    output logic       [NumPairs-1:0] take_ready_quiet_o,
    output line_addr_t [NumPairs-1:0] take_line_o,
    output epoch_t     [NumPairs-1:0] take_epoch_o,
    output logic       [NumPairs-1:0] take_pend_o,
    output logic       [NumPairs-1:0] take_live_o,
    output logic       [NumPairs-1:0] take_allocs_o,
    output logic       [NumPairs-1:0] take_allocs_ahead_o,
    output alloc_req_t                take_req_o,
    output gather_t    [NumPairs-1:0] take_swap_o,
    output gather_t    [NumPairs-1:0] take_swap_quiet_o
);

  // lookahead result held for the pair's next line
  typedef struct packed {
    logic       valid;
    logic       alloc;
    disc_cnt_t  cnt;
    set_t       set;
    tag_t       tag;
    epoch_t     epoch;
    way_t       way;
    way_mask_t  same;
    line_addr_t next;
  } hold_t;

  // held result taken in the cycle after its head request, with the request's first beat
  typedef struct packed {
    logic       valid;
    disc_cnt_t  cnt;
    beat_idx_t  beat;
    logic       alloc;
    set_t       set;
    tag_t       tag;
    epoch_t     epoch;
    way_t       way;
    way_mask_t  same;
    line_addr_t next;
  } take_t;

  hold_t [NumPairs-1:0] hold_q;
  hold_t [NumPairs-1:0] hold_d;
  take_t [NumPairs-1:0] take_q;
  logic [NumPairs-1:0] ahead_pend_q;
  logic [NumPairs-1:0] ahead_pend_d;
  logic [NumPairs-1:0] ahead_fly_q;
  logic [NumPairs-1:0] ahead_fly_d;
  line_addr_t [NumPairs-1:0] ahead_line_q;
  line_addr_t [NumPairs-1:0] ahead_line_d;
  epoch_t [NumPairs-1:0] ahead_epoch_q;
  epoch_t [NumPairs-1:0] ahead_epoch_d;
  pair_t ahead_ptr_q;
  pair_t turn_q;
  pair_t turn_d;

  // A free in the set of a held result is compared a cycle early, from the free picker's
  // search, to keep the picker's set register off the take.
  logic [NumPairs-1:0] hold_free_q;

  line_addr_t [NumPairs-1:0] head_line;
  logic [NumPairs-1:0] hold_ok;
  logic [NumPairs-1:0] hold_match;

  // anything that can change a held result: allocation, free or refusal in its set
  function automatic logic held_set_event(set_t set, logic alloc_valid, set_t alloc_set,
                                          logic free_valid, set_t free_set, logic front_valid,
                                          set_t front_set);
    return (alloc_valid && (alloc_set == set)) || (free_valid && (free_set == set)) ||
           (front_valid && (front_set == set));
  endfunction

  // A held result is matched against the arriving head, because the port must show the held
  // line in the next cycle. The compare only loads registers.
  for (genvar p = 0; p < NumPairs; p++) begin : g_match
    assign head_line[p] = head_i[p].addr[AddrW-1:LineOffW];
    // a held allocation without quota leaves the request to the lookup, which refuses it
    assign hold_ok[p] = hold_q[p].valid && (!hold_q[p].alloc || may_alloc_i[p]);
    assign hold_match[p] = head_valid_i[p] && hold_ok[p] &&
                           (head_line[p] == {hold_q[p].tag, hold_q[p].set}) &&
                           (head_i[p].epoch == hold_q[p].epoch);
    assign hold_wait_o[p] = wr_valid_i[p] && hold_ok[p] &&
                            (wr_line_i[p] == {hold_q[p].tag, hold_q[p].set}) &&
                            (wr_epoch_i[p] == hold_q[p].epoch);
    assign ahead_wait_o[p] = ahead_fly_q[p] && wr_valid_i[p] &&
                             (wr_line_i[p] == ahead_line_q[p]) &&
                             (wr_epoch_i[p] == ahead_epoch_q[p]);
    assign hold_wait_quiet_o[p] = wr_quiet_i[p] && hold_ok[p] &&
                                  (wr_line_i[p] == {hold_q[p].tag, hold_q[p].set}) &&
                                  (wr_epoch_i[p] == hold_q[p].epoch);
    assign ahead_wait_quiet_o[p] = ahead_fly_q[p] && wr_quiet_i[p] &&
                                   (wr_line_i[p] == ahead_line_q[p]) &&
                                   (wr_epoch_i[p] == ahead_epoch_q[p]);
    assign hold_valid_o[p] = hold_q[p].valid;
  end

  // The take gives way to what the deciding lookup and this cycle's events may do in either
  // cycle, and allocates only on its pair's turn.
  logic next_alloc;
  logic next_front;
  logic next_alloc_quiet;
  logic next_front_quiet;

  assign next_alloc = next_i.valid && !next_i.ahead && !next_i.dirty && (next_i.dec == DecAlloc);
  assign next_front = next_i.valid && !next_i.ahead && !next_i.dirty &&
                      (next_i.dec == DecRefuse) && (next_i.reason != RefuseQuota);
  assign next_alloc_quiet = next_i.valid && !next_i.ahead && !next_dirty_quiet_i &&
                            (next_i.dec == DecAlloc);
  assign next_front_quiet = next_i.valid && !next_i.ahead && !next_dirty_quiet_i &&
                            (next_i.dec == DecRefuse) && (next_i.reason != RefuseQuota);

  for (genvar p = 0; p < NumPairs; p++) begin : g_take
    logic set_busy;
    assign set_busy = held_set_event(
        hold_q[p].set,
        alloc_valid_i,
        alloc_set_i,
        free_valid_i,
        free_set_i,
        front_valid_i,
        front_set_i
    ) || (free_next_i && (free_next_set_i == hold_q[p].set)) ||
        (next_alloc && (hold_q[p].alloc || (next_i.set == hold_q[p].set))) ||
        (next_front && (next_i.set == hold_q[p].set));
    assign take_ready_o[p] = hold_match[p] && room_i[p] && steady_i[p] && perm_i[p] &&
                             !inflight_i[p] && !refused_i[p] && !take_q[p].valid &&
                             !wait_req_i[p] && !global_change_i && !port_epoch_event_i &&
                             !hold_free_q[p] && !set_busy &&
                             (hold_q[p].cnt == disc_cnt_i[p]) && !discard_i[p] &&
                             (!hold_q[p].alloc || ((turn_q == pair_t'(p)) &&
                                                   may_alloc_next_i[p]));

    logic set_busy_quiet;
    assign set_busy_quiet = held_set_event(
        hold_q[p].set,
        alloc_quiet_valid_i,
        alloc_quiet_set_i,
        free_valid_i,
        free_set_i,
        front_quiet_valid_i,
        front_quiet_set_i
    ) || (free_next_i && (free_next_set_i == hold_q[p].set)) ||
        (next_alloc_quiet && (hold_q[p].alloc || (next_i.set == hold_q[p].set))) ||
        (next_front_quiet && (next_i.set == hold_q[p].set));
    assign take_ready_quiet_o[p] = hold_match[p] && room_i[p] && steady_i[p] && perm_i[p] &&
                                   !inflight_i[p] && !refused_i[p] && !take_q[p].valid &&
                                   !wait_req_quiet_i[p] && !global_change_i &&
                                   !hold_free_q[p] && !set_busy_quiet &&
                                   (hold_q[p].cnt == disc_cnt_i[p]) &&
                                   (!hold_q[p].alloc || ((turn_q == pair_t'(p)) &&
                                                         may_alloc_next_i[p]));
    // the port shows the held line from the cycle of the take, so only a discard stops it
    assign take_live_o[p] = take_q[p].valid && (take_q[p].cnt == disc_cnt_i[p]) && !discard_i[p];
    assign take_allocs_o[p] = take_live_o[p] && take_q[p].alloc;
    assign take_allocs_ahead_o[p] = take_q[p].valid && take_q[p].alloc;
    assign take_line_o[p] = {hold_q[p].tag, hold_q[p].set};
    assign take_epoch_o[p] = hold_q[p].epoch;
    assign take_pend_o[p] = take_q[p].valid;
  end

  always_comb begin
    take_swap_quiet_o = '0;
    for (int p = 0; p < NumPairs; p++) begin
      if (take_q[p].valid && (take_q[p].cnt == disc_cnt_i[p])) begin
        take_swap_quiet_o[p].valid = 1'b1;
        take_swap_quiet_o[p].set   = take_q[p].set;
        take_swap_quiet_o[p].way   = take_q[p].way;
        take_swap_quiet_o[p].tag   = take_q[p].tag;
        take_swap_quiet_o[p].epoch = take_q[p].epoch;
        take_swap_quiet_o[p].rmw   = !take_q[p].alloc;
        take_swap_quiet_o[p].first = '1;
        take_swap_quiet_o[p].last  = '0;
      end
    end
  end

  always_comb begin
    take_req_o  = '0;
    take_swap_o = '0;
    for (int p = 0; p < NumPairs; p++) begin
      if (take_allocs_o[p]) begin
        take_req_o = '{
            valid: 1'b1,
            pair: pair_t'(p),
            set: take_q[p].set,
            way: take_q[p].way,
            tag: take_q[p].tag,
            epoch: take_q[p].epoch,
            same: take_q[p].same,
            beat: take_q[p].beat
        };
      end
      if (take_live_o[p]) begin
        take_swap_o[p].valid = 1'b1;
        take_swap_o[p].set   = take_q[p].set;
        take_swap_o[p].way   = take_q[p].way;
        take_swap_o[p].tag   = take_q[p].tag;
        take_swap_o[p].epoch = take_q[p].epoch;
        take_swap_o[p].rmw   = !take_q[p].alloc;
        take_swap_o[p].first = '1;
        take_swap_o[p].last  = '0;
      end
    end
  end

  // the turn goes first to a request that waited for it, then to a pair at the last beat of its
  // line, and stays while its pair still holds an allocation
  function automatic pair_t next_turn(logic [NumPairs-1:0] holders, logic [NumPairs-1:0] waiting,
                                      logic [NumPairs-1:0] last, pair_t turn);
    pair_t res;
    res = turn;
    if ((waiting & holders) != '0) begin
      res = rr_pair(waiting & holders, next_pair(turn));
    end else if ((last & holders) != '0) begin
      res = rr_pair(last & holders, next_pair(turn));
    end else if (!pair_bit(holders, turn) && (holders != '0)) begin
      res = rr_pair(holders, next_pair(turn));
    end
    return res;
  endfunction

  // Only the pair holding the turn can take a held allocation, so the turn is formed both ways
  // and the take of the turn pair selects one. The arriving head's compare then reaches the turn
  // through a multiplexer alone.
  logic [NumPairs-1:0] hold_keep;
  logic [NumPairs-1:0] hold_new;
  logic turn_take;
  pair_t turn_kept;
  pair_t turn_taken;

  always_comb begin
    logic [NumPairs-1:0] holders;
    logic [NumPairs-1:0] holders_taken;
    logic [NumPairs-1:0] waiting;
    logic [NumPairs-1:0] waiting_taken;
    for (int p = 0; p < NumPairs; p++) begin
      holders[p] = hold_keep[p];
      holders_taken[p] = hold_keep[p] && ((pair_t'(p) != turn_q) || hold_new[p]);
      waiting[p] = hold_wait_o[p] && hold_q[p].alloc;
      waiting_taken[p] = waiting[p] && (pair_t'(p) != turn_q);
    end
    turn_kept  = next_turn(holders, waiting, beat_last_i, turn_q);
    turn_taken = next_turn(holders_taken, waiting_taken, beat_last_i, turn_q);
  end

  logic [NumPairs-1:0] hold_alloc;

  for (genvar p = 0; p < NumPairs; p++) begin : g_hold_alloc
    assign hold_alloc[p] = hold_q[p].alloc;
  end

  assign turn_take = pair_bit(take_ready_o & hold_alloc, turn_q);
  assign turn_d = turn_take ? turn_taken : turn_kept;

  // lookahead: a pair that starts a line asks for the next one
  logic [NumPairs-1:0] ahead_cand;
  line_addr_t [NumPairs-1:0] ahead_target;
  epoch_t [NumPairs-1:0] ahead_target_epoch;
  pair_t ahead_pair;
  line_addr_t dec_next;

  assign dec_next = {dec_i.tag, dec_i.set} + 1'b1;

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      ahead_cand[p] = ahead_pend_q[p];
      ahead_target[p] = ahead_line_q[p];
      ahead_target_epoch[p] = ahead_epoch_q[p];
      if (dec_take_i[p]) begin
        ahead_cand[p] = 1'b1;
        ahead_target[p] = dec_next;
        ahead_target_epoch[p] = dec_i.epoch;
      end
      if (take_live_o[p]) begin
        ahead_cand[p] = 1'b1;
        ahead_target[p] = take_q[p].next;
        ahead_target_epoch[p] = take_q[p].epoch;
      end
      if (late_discard_i[p]) ahead_cand[p] = 1'b0;
    end
  end

  assign ahead_valid_o = ahead_slot_i && (|ahead_cand);
  assign ahead_pair = rr_pair(ahead_cand, ahead_ptr_q);

  always_comb begin
    ahead_o = '0;
    ahead_o.valid = ahead_valid_o;
    ahead_o.ahead = 1'b1;
    ahead_o.pair = ahead_pair;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_t'(p) == ahead_pair) begin
        ahead_o.set   = ahead_target[p][SetW-1:0];
        ahead_o.tag   = ahead_target[p][LineAddrW-1-:TagW];
        ahead_o.epoch = ahead_target_epoch[p];
        ahead_o.cnt   = disc_cnt_i[p];
      end
    end
  end

  // lookahead state and held results
  logic dec_hold;
  assign dec_hold = dec_i.valid && dec_i.ahead && !dec_i.dirty && (dec_i.dec != DecRefuse) &&
                    dec_fresh_i && !global_change_i && !held_set_event(
      dec_i.set, alloc_valid_i, alloc_set_i, free_valid_i, free_set_i, front_valid_i, front_set_i
  );

  always_comb begin
    hold_d = hold_q;
    ahead_pend_d = ahead_pend_q;
    ahead_fly_d = ahead_fly_q;
    ahead_line_d = ahead_line_q;
    ahead_epoch_d = ahead_epoch_q;
    hold_keep = '0;
    hold_new = '0;
    for (int p = 0; p < NumPairs; p++) begin
      logic current;
      logic stays;
      current = (dec_i.pair == pair_t'(p)) && (ahead_line_q[p] == {dec_i.tag, dec_i.set}) &&
                (ahead_epoch_q[p] == dec_i.epoch);
      stays = hold_q[p].valid && hold_q[p].alloc;
      if (global_change_i || held_set_event(
              hold_q[p].set,
              alloc_valid_i,
              alloc_set_i,
              free_valid_i,
              free_set_i,
              front_valid_i,
              front_set_i
          ) || (hold_q[p].alloc && !may_alloc_i[p])) begin
        hold_d[p].valid = 1'b0;
        stays = 1'b0;
      end
      if (take_ready_o[p]) hold_d[p].valid = 1'b0;
      if (dec_i.valid && dec_i.ahead && current) begin
        ahead_fly_d[p] = 1'b0;
        if (dec_hold && ahead_fly_q[p]) begin
          hold_new[p] = 1'b1;
          stays = dec_i.dec == DecAlloc;
          hold_d[p] = '{
              valid: 1'b1,
              alloc: dec_i.dec == DecAlloc,
              cnt: dec_i.cnt,
              set: dec_i.set,
              tag: dec_i.tag,
              epoch: dec_i.epoch,
              way: dec_i.way,
              same: dec_i.same,
              next: dec_next
          };
        end
      end
      // a new target makes an older lookahead of the pair stale
      if (ahead_cand[p]) begin
        ahead_fly_d[p]   = 1'b0;
        ahead_pend_d[p]  = 1'b1;
        ahead_line_d[p]  = ahead_target[p];
        ahead_epoch_d[p] = ahead_target_epoch[p];
      end
      if (ahead_valid_o && (ahead_pair == pair_t'(p))) begin
        ahead_pend_d[p] = 1'b0;
        ahead_fly_d[p]  = 1'b1;
      end
      if ((wait_valid_i && (wait_pair_i == pair_t'(p))) || late_discard_i[p]) begin
        ahead_pend_d[p] = 1'b0;
      end
      if (convert_i && (convert_pair_i == pair_t'(p))) ahead_fly_d[p] = 1'b0;
      if (late_discard_i[p]) begin
        ahead_fly_d[p] = 1'b0;
        hold_d[p].valid = 1'b0;
        stays = 1'b0;
      end
      hold_keep[p] = stays;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
      take_q <= '0;
      ahead_pend_q <= '0;
      ahead_fly_q <= '0;
      ahead_line_q <= '0;
      ahead_epoch_q <= '0;
      ahead_ptr_q <= '0;
      turn_q <= '0;
      hold_free_q <= '0;
    end else begin
      hold_q <= hold_d;
      for (int p = 0; p < NumPairs; p++) begin
        take_q[p] <= '{
            valid: take_ready_o[p],
            cnt: disc_cnt_i[p],
            beat: head_i[p].addr[LineOffW-1:BeatOffW],
            alloc: hold_q[p].alloc,
            set: hold_q[p].set,
            tag: hold_q[p].tag,
            epoch: hold_q[p].epoch,
            way: hold_q[p].way,
            same: hold_q[p].same,
            next: hold_q[p].next
        };
        hold_free_q[p] <= free_next_i && (free_next_set_i == hold_d[p].set);
      end
      ahead_pend_q  <= ahead_pend_d;
      ahead_fly_q   <= ahead_fly_d;
      ahead_line_q  <= ahead_line_d;
      ahead_epoch_q <= ahead_epoch_d;
      if (ahead_valid_o) ahead_ptr_q <= next_pair(ahead_pair);
      turn_q <= turn_d;
    end
  end

  `EB_ASSERT(OneHeldAlloc, $onehot0(take_allocs_o))
  `EB_COVER(HeldTaken, |take_live_o)
  `EB_COVER(HeldTakenTogether, $countones(take_live_o) > 1)

  for (genvar p = 0; p < NumPairs; p++) begin : g_take_check
    `EB_ASSERT(HeldFreeSeenEarly, hold_free_q[p] == (free_valid_i && (free_set_i == hold_q[p].set)))
    `EB_ASSERT(HoldKeptAsHeld,
               !take_ready_o[p] |-> hold_keep[p] == (hold_d[p].valid && hold_d[p].alloc))
    `EB_ASSERT(HeldAllocOnTurn, take_ready_o[p] && hold_q[p].alloc |-> turn_q == pair_t'(p))
    `EB_ASSERT(TakeQuietStopped, take_ready_o[p] == (take_ready_quiet_o[p] && !port_epoch_event_i))
    `EB_ASSERT(SwapQuietStopped, take_swap_o[p] == (discard_i[p] ? '0 : take_swap_quiet_o[p]))
  end

endmodule
