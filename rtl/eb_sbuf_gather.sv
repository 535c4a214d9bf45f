`include "eb_assert.svh"

module eb_sbuf_gather
  import eb_pkg::*;
  import eb_sbuf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // a beat is presented only while ready_o is high, for line_o in epoch_o
    input  logic       wr_valid_i,
    input  sb_wr_t     wr_i,
    output logic       wr_ready_o,
    output line_addr_t wr_line_o,
    output epoch_t     wr_epoch_o,
    // the port of the next cycle, for the capture unit's ready registers
    output logic       wr_ready_next_o,
    output line_addr_t wr_line_next_o,
    output epoch_t     wr_epoch_next_o,

    // head request of the pair in this cycle, before its discard
    input  logic     req_quiet_i,
    input  sb_head_t req_i,
    output logic     need_o,
    output logic     need_quiet_o,
    output logic     room_o,
    output logic     steady_o,

    input disc_cnt_t disc_cnt_i,
    input logic      flush_i,
    input logic      discard_i,
    // discard of the pair, a cycle after the port
    input logic      late_discard_i,
    // any commit or discard at the ports
    input logic      epoch_event_i,
    input logic      inflight_i,

    // Line from the lookup in this cycle, the line it swaps in next cycle, and a swap of this
    // cycle shown on the port but stopped by a discard of the pair. The quiet swap and take are
    // those of a cycle without a commit or discard at the ports.
    input gather_t    swap_i,
    input gather_t    swap_quiet_i,
    input logic       take_quiet_i,
    input line_addr_t take_line_i,
    input epoch_t     take_epoch_i,
    input logic       cancel_i,

    // flush queue towards the way banks
    output gather_t                    gather_o,
    output gather_t   [FlushDepth-1:0] queue_o,
    input  logic                       pop_i,

    output logic   gather_valid_o,
    output epoch_t gather_epoch_o
);

  localparam int unsigned QueueCntW = $clog2(FlushDepth + 1);

  gather_t gather_q;
  gather_t gather_d;
  gather_t [FlushDepth-1:0] queue_q;
  gather_t [FlushDepth-1:0] queue_d;
  logic [QueueCntW-1:0] count_q;
  logic [QueueCntW-1:0] count_d;
  logic flush_pend_q;
  logic flush_pend_d;
  disc_cnt_t flush_cnt_q;

  // beat boundary register
  logic beat_valid_q;
  disc_cnt_t beat_cnt_q;
  // verilator lint_off UNUSEDSIGNAL
  // the line and epoch of a beat are checked against the gather register, not used
  sb_wr_t beat_q;
  // verilator lint_on UNUSEDSIGNAL

  // write port registers: the line that a beat presented in this cycle merges into
  logic port_valid_q;
  logic port_valid_d;
  line_addr_t port_line_q;
  line_addr_t port_line_d;
  epoch_t port_epoch_q;
  epoch_t port_epoch_d;

  logic beat_live;
  logic swap_closing;
  logic flush_live;
  logic push;
  gather_t push_ent;
  gather_t merged;

  function automatic gather_t merge_beat(gather_t ent, data_t data, strb_t strb, beat_idx_t idx);
    gather_t res;
    res = ent;
    for (int b = 0; b < StrbW; b++) begin
      if (strb[b]) begin
        res.img.data[(int'(idx)*StrbW+b)*8+:8] = data[b*8+:8];
        res.img.mask[int'(idx)*StrbW+b] = 1'b1;
      end
    end
    if (idx < ent.first) res.first = idx;
    if (idx > ent.last) res.last = idx;
    return res;
  endfunction

  // an entry from before a discard of the pair writes nothing
  assign beat_live = beat_valid_q && (beat_cnt_q == disc_cnt_i) && !discard_i;
  assign flush_live = flush_pend_q && (flush_cnt_q == disc_cnt_i) && !discard_i;

  assign room_o = count_q < QueueCntW'(FlushDepth);
  assign steady_o = !flush_i && !flush_pend_q;
  assign need_quiet_o = req_quiet_i && room_o &&
                        !(port_valid_q && (req_i.addr[AddrW-1:LineOffW] == port_line_q) &&
                          (req_i.epoch == port_epoch_q));
  assign need_o = need_quiet_o && !discard_i;

  always_comb begin
    merged = gather_q;
    if (beat_live) begin
      merged = merge_beat(gather_q, beat_q.data, beat_q.strb, beat_q.addr[LineOffW-1:BeatOffW]);
    end
    gather_d = merged;
    push = 1'b0;
    push_ent = merged;

    // A line is swapped in with an empty span, which its first beat sets. A line whose write
    // moved to the next epoch can leave with no beat, and then takes one beat without strobes
    // unless the way banks merge it with the span already stored.
    if ((merged.first > merged.last) && !merged.rmw) begin
      push_ent.first = '0;
      push_ent.last  = '0;
    end

    // a new line pushes the old one out, with the beat of the last cycle
    if (swap_i.valid) begin
      push = gather_q.valid;
      gather_d = swap_i;
      gather_d.valid = 1'b1;
      gather_d.img = '0;
    end else if (flush_live && gather_q.valid &&
                 (count_q + QueueCntW'(inflight_i) < QueueCntW'(FlushDepth))) begin
      push = 1'b1;
      gather_d.valid = 1'b0;
    end

    // A line swapped in with the epoch-end flush or while it waits may still be of the closing
    // epoch, since a shown line is swapped in even when a marker moves the write on. Unless it
    // is of a later epoch than the line it pushes out, it is flushed in the next cycle too.
    swap_closing = swap_i.valid && (!gather_q.valid || (swap_i.epoch == gather_q.epoch));
    flush_pend_d = (flush_i || flush_live) && (swap_i.valid ? swap_closing :
                                               (flush_i || (gather_q.valid && !push)));

    // queue, pop then push
    queue_d = queue_q;
    count_d = count_q;
    if (pop_i) begin
      for (int i = 0; i < FlushDepth - 1; i++) queue_d[i] = queue_q[i+1];
      queue_d[FlushDepth-1] = '0;
      count_d = count_q - 1'b1;
    end
    if (push) begin
      queue_d[count_d] = push_ent;
      count_d = count_d + 1'b1;
    end

    if (late_discard_i) begin
      gather_d = '0;
      queue_d = '0;
      count_d = '0;
      flush_pend_d = 1'b0;
    end
  end

  // The port shows the line of the next cycle, a held line one cycle before its swap. It is
  // formed without the discard and the commits of this cycle, which select the result last: the
  // pair's discard stops its swap and flush, and any such event stops the take.
  logic flush_quiet;
  logic drop_quiet;
  logic pend_quiet;
  logic take;
  logic kept_valid;
  line_addr_t kept_line;
  line_addr_t stopped_line;
  epoch_t kept_epoch;
  epoch_t stopped_epoch;

  always_comb begin
    flush_quiet = flush_pend_q && (flush_cnt_q == disc_cnt_i);
    drop_quiet = flush_quiet && gather_q.valid &&
                 (count_q + QueueCntW'(inflight_i) < QueueCntW'(FlushDepth));
    pend_quiet = (flush_i || flush_quiet) &&
                 (swap_quiet_i.valid ?
                  (!gather_q.valid || (swap_quiet_i.epoch == gather_q.epoch)) :
                  (flush_i || (gather_q.valid && !drop_quiet)));
    kept_valid = (swap_quiet_i.valid || (gather_q.valid && !drop_quiet)) && !pend_quiet;
    kept_line = swap_quiet_i.valid ? {swap_quiet_i.tag, swap_quiet_i.set} :
                                     {gather_q.tag, gather_q.set};
    kept_epoch = swap_quiet_i.valid ? swap_quiet_i.epoch : gather_q.epoch;
    stopped_line = {gather_q.tag, gather_q.set};
    stopped_epoch = gather_q.epoch;
    if (late_discard_i) begin
      kept_line = '0;
      kept_epoch = '0;
      stopped_line = '0;
      stopped_epoch = '0;
    end
  end

  assign take = take_quiet_i && !epoch_event_i;

  always_comb begin
    port_valid_d = (take || kept_valid) && !discard_i && !late_discard_i;
    port_line_d  = discard_i ? stopped_line : take ? take_line_i : kept_line;
    port_epoch_d = discard_i ? stopped_epoch : take ? take_epoch_i : kept_epoch;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_q <= '0;
      queue_q <= '0;
      count_q <= '0;
      flush_pend_q <= 1'b0;
      flush_cnt_q <= '0;
      beat_valid_q <= 1'b0;
      beat_cnt_q <= '0;
      beat_q <= '0;
      port_valid_q <= 1'b0;
      port_line_q <= '0;
      port_epoch_q <= '0;
    end else begin
      gather_q <= gather_d;
      queue_q <= queue_d;
      count_q <= count_d;
      flush_pend_q <= flush_pend_d;
      if (flush_i) flush_cnt_q <= disc_cnt_i;
      beat_valid_q <= wr_valid_i && !late_discard_i;
      beat_cnt_q <= disc_cnt_i;
      if (wr_valid_i) beat_q <= wr_i;
      port_valid_q <= port_valid_d;
      port_line_q <= port_line_d;
      port_epoch_q <= port_epoch_d;
    end
  end

  assign wr_ready_o = port_valid_q && !cancel_i;
  assign wr_line_o = port_line_q;
  assign wr_epoch_o = port_epoch_q;
  assign wr_ready_next_o = port_valid_d;
  assign wr_line_next_o = port_line_d;
  assign wr_epoch_next_o = port_epoch_d;

  // fwd sees the beat of the last cycle as part of the gather register
  assign gather_o = merged;
  assign queue_o = queue_q;
  assign gather_valid_o = (gather_q.valid || (count_q != '0)) && !late_discard_i;
  assign gather_epoch_o = (count_q != '0) ? queue_q[0].epoch : gather_q.epoch;

  `EB_ASSERT(QueueNoOverflow, push |-> (count_q - QueueCntW'(pop_i) < QueueCntW'(FlushDepth)))
  `EB_ASSERT(PopOnlyValid, pop_i |-> (count_q != '0))
  `EB_ASSERT(HeadValid, (count_q != '0) |-> queue_q[0].valid)
  `EB_ASSERT(NoSwapOnDiscard, late_discard_i |-> !swap_i.valid && !pop_i)
  `EB_ASSERT(BeatOnReady, wr_valid_i |-> wr_ready_o)
  `EB_ASSERT(SwapQuiet, swap_i == (discard_i ? '0 : swap_quiet_i))
  `EB_ASSERT(PortKeptQuiet,
             !discard_i && !late_discard_i |-> (kept_valid == (gather_d.valid && !flush_pend_d)) &&
                                               (kept_line == {gather_d.tag, gather_d.set}) &&
                                               (kept_epoch == gather_d.epoch))
  `EB_ASSERT(PortStoppedQuiet,
             discard_i |-> (stopped_line == {gather_d.tag, gather_d.set}) &&
                           (stopped_epoch == gather_d.epoch))
  `EB_ASSERT(PortKept, 1'b1 |=> !$past(wr_ready_next_o) || discard_i || wr_ready_o)
  `EB_ASSERT(BeatForPortLine,
             wr_valid_i |-> (wr_i.addr[AddrW-1:LineOffW] == port_line_q) &&
                            (wr_i.epoch == port_epoch_q))
  `EB_ASSERT(BeatMergesOwnLine,
             beat_live |-> gather_q.valid && ({gather_q.tag, gather_q.set} ==
                                              beat_q.addr[AddrW-1:LineOffW]) &&
                           (gather_q.epoch == beat_q.epoch))
  `EB_ASSERT(SwapTakesPortLine,
             swap_i.valid && wr_valid_i |-> {swap_i.tag, swap_i.set} == wr_i.addr[AddrW-1:LineOffW])

endmodule
