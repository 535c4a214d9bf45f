`include "eb_assert.svh"

module eb_drain_wdata
  import eb_pkg::*;
#(
    parameter  int unsigned Depth = 12,
    localparam int unsigned CntW  = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // bursts in address order, refused ones only popped
    input  logic                 order_push_i,
    input  logic                 order_pass_i,
    input  pair_t                order_pair_i,
    input  beat_idx_t            order_len_i,
    input  logic                 aw_fire_i,
    output logic      [CntW-1:0] order_count_o,
    output logic                 held_last_o,

    // line buffer head
    input  logic                     buf_valid_i,
    input  data_t [BeatsPerLine-1:0] buf_data_i,
    input  strb_t [BeatsPerLine-1:0] buf_strb_i,
    output logic                     buf_pop_o,

    // manager w channel
    output axi_w_t w_o,
    output logic   w_valid_o,
    input  logic   w_ready_i,

    output logic [NumPairs-1:0][DrainIncW-1:0] drained_o
);

  typedef struct packed {
    logic      pass;
    pair_t     pair;
    beat_idx_t len;
  } worder_t;

  typedef struct packed {
    axi_w_t               w;
    pair_t                pair;
    logic [DrainIncW-1:0] bytes;
  } wbeat_t;

  worder_t                                  push_data;
  logic                                     order_push_ready;
  logic                                     order_valid;
  worder_t                                  order_head;
  beat_idx_t                                beat_q;
  logic      [DrainIncW-1:0]                beat_bytes;
  logic                                     push;
  logic                                     push_ready;
  wbeat_t                                   push_beat;
  logic                                     out_valid_q;
  wbeat_t                                   out_q;
  logic                                     spare_valid_q;
  wbeat_t                                   spare_q;
  logic                                     w_fire;
  logic      [     CntW-1:0]                taken_q;
  logic      [ NumPairs-1:0][DrainIncW-1:0] drained_d;
  logic      [ NumPairs-1:0][DrainIncW-1:0] drained_q;

  // burst order
  assign push_data.pass = order_pass_i;
  assign push_data.pair = order_pair_i;
  assign push_data.len  = order_len_i;

  eb_fifo #(
      .Width($bits(worder_t)),
      .Depth(Depth)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(order_push_i),
      .push_data_i (push_data),
      .push_ready_o(order_push_ready),
      .pop_valid_o (order_valid),
      .pop_data_o  (order_head),
      .pop_ready_i (buf_pop_o),
      .count_o     (order_count_o)
  );

  // next beat
  eb_popcount #(
      .Width(StrbW)
  ) u_beat_bytes (
      .vec_i  (buf_strb_i[beat_q]),
      .count_o(beat_bytes)
  );

  // bursts whose AW was taken and whose first beat is not yet pushed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      taken_q <= taken_q + CntW'(aw_fire_i) - CntW'(push && (beat_q == '0));
    end
  end

  assign push_ready = !spare_valid_q && ((beat_q != '0) || (taken_q != '0));
  assign push = order_valid && buf_valid_i && order_head.pass && push_ready;
  assign push_beat.w.data = buf_data_i[beat_q];
  assign push_beat.w.strb = buf_strb_i[beat_q];
  assign push_beat.w.last = beat_q == order_head.len;
  assign push_beat.pair = order_head.pair;
  assign push_beat.bytes = beat_bytes;

  always_comb begin
    buf_pop_o = 1'b0;
    if (order_valid && buf_valid_i) begin
      if (!order_head.pass) begin
        buf_pop_o = 1'b1;
      end else if (push && (beat_q == order_head.len)) begin
        buf_pop_o = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (push) begin
      beat_q <= (beat_q == order_head.len) ? '0 : beat_q + 1'b1;
    end
  end

  // The beat register takes the next beat whenever it is free or its beat leaves, and a spare
  // register holds a beat pushed while the port stalls. The push then depends on the spare alone,
  // so w_ready reaches only these two registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      out_q         <= '0;
      spare_valid_q <= 1'b0;
      spare_q       <= '0;
    end else if (!out_valid_q || w_ready_i) begin
      if (spare_valid_q) begin
        out_valid_q   <= 1'b1;
        out_q         <= spare_q;
        spare_valid_q <= 1'b0;
      end else begin
        out_valid_q <= push;
        if (push) begin
          out_q <= push_beat;
        end
      end
    end else if (push) begin
      spare_valid_q <= 1'b1;
      spare_q       <= push_beat;
    end
  end

  // a burst whose last beat waits in the spare still counts against the bursts in flight
  assign held_last_o = spare_valid_q && spare_q.w.last;

  assign w_o         = out_q.w;
  assign w_valid_o   = out_valid_q;
  assign w_fire      = out_valid_q && w_ready_i;

  // bytes drained per pair
  always_comb begin
    drained_d = '0;
    if (w_fire) begin
      drained_d[out_q.pair] = out_q.bytes;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q <= '0;
    end else begin
      drained_q <= drained_d;
    end
  end

  assign drained_o = drained_q;

  `EB_ASSERT(order_never_full, order_push_i |-> order_push_ready)
  `EB_ASSERT(order_has_data, order_valid |-> buf_valid_i)
  `EB_ASSERT(w_stable, w_valid_o && !w_ready_i |=> w_valid_o && $stable(w_o))
  `EB_ASSERT(spare_behind_beat, spare_valid_q |-> out_valid_q)
  `EB_ASSERT(taken_in_order, taken_q <= order_count_o)

endmodule
