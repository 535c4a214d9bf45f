`include "eb_assert.svh"

module eb_sbuf_gather
  import eb_pkg::*;
  import eb_sbuf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic   wr_valid_i,
    input  sb_wr_t wr_i,
    output logic   wr_ready_o,
    output logic   need_o,
    output logic   room_o,

    // the lookup takes the beat for a new line, whether or not it is presented
    input logic ready_i,

    input logic flush_i,
    // discard of the pair, a cycle after the port
    input logic discard_i,
    input logic inflight_i,

    // line from the lookup, takes the presented beat
    input gather_t swap_i,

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

  line_addr_t beat_line;
  beat_idx_t beat_idx;
  logic line_hit;
  logic hit;
  logic push;
  gather_t push_ent;
  gather_t merged;

  assign beat_line = wr_i.addr[AddrW-1:LineOffW];
  assign beat_idx = wr_i.addr[LineOffW-1:BeatOffW];
  // ready does not wait for valid, so that the core's w ready never depends on its w valid
  // the register is dropped at the end of a discard cycle, so a beat of the renumbered epoch
  // must not merge into it then
  assign line_hit = gather_q.valid && !discard_i && ({gather_q.tag, gather_q.set} == beat_line) &&
                    (gather_q.epoch == wr_i.epoch);
  assign hit = wr_valid_i && line_hit;
  assign wr_ready_o = line_hit || ready_i;
  assign room_o = count_q < QueueCntW'(FlushDepth);
  assign need_o = wr_valid_i && !hit && room_o;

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

  always_comb begin
    merged = merge_beat(gather_q, wr_i.data, wr_i.strb, beat_idx);
    gather_d = hit ? merged : gather_q;
    push = 1'b0;
    push_ent = gather_d;

    // a new line pushes the old one out
    if (swap_i.valid) begin
      push = gather_q.valid;
      push_ent = gather_q;
      gather_d = swap_i;
      gather_d.valid = 1'b1;
      gather_d.first = beat_idx;
      gather_d.last = beat_idx;
      gather_d.img = '0;
      gather_d = merge_beat(gather_d, wr_i.data, wr_i.strb, beat_idx);
    end else if (flush_pend_q && gather_q.valid &&
                 (count_q + QueueCntW'(inflight_i) < QueueCntW'(FlushDepth))) begin
      push = 1'b1;
      push_ent = gather_d;
      gather_d.valid = 1'b0;
    end

    flush_pend_d = flush_i || (flush_pend_q && gather_q.valid && !(push && !swap_i.valid));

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

    if (discard_i) begin
      gather_d = '0;
      queue_d = '0;
      count_d = '0;
      flush_pend_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_q <= '0;
      queue_q <= '0;
      count_q <= '0;
      flush_pend_q <= 1'b0;
    end else begin
      gather_q <= gather_d;
      queue_q <= queue_d;
      count_q <= count_d;
      flush_pend_q <= flush_pend_d;
    end
  end

  assign gather_o = gather_q;
  assign queue_o = queue_q;
  assign gather_valid_o = (gather_q.valid || (count_q != '0)) && !discard_i;
  assign gather_epoch_o = (count_q != '0) ? queue_q[0].epoch : gather_q.epoch;

  `EB_ASSERT(QueueNoOverflow, push |-> (count_q - QueueCntW'(pop_i) < QueueCntW'(FlushDepth)))
  `EB_ASSERT(PopOnlyValid, pop_i |-> (count_q != '0))
  `EB_ASSERT(SwapOnlyPresented, swap_i.valid |-> wr_valid_i && !hit)
  `EB_ASSERT(AcceptedBeatTaken, wr_valid_i && wr_ready_o |-> hit || swap_i.valid)
  `EB_ASSERT(HeadValid, (count_q != '0) |-> queue_q[0].valid)
  `EB_ASSERT(NoSwapOnDiscard, discard_i |-> !swap_i.valid && !pop_i)

endmodule
