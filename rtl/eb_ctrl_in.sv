`include "eb_assert.svh"

module eb_ctrl_in
  import eb_pkg::*;
(
    input logic clk_i,
    // the reset also disables the concurrent checks
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // control port of one core
    input ctrl_in_t ctrl_i,
    input logic     ckpt_ready_i,
    input logic     discard_i,

    // registered copy
    output ctrl_in_t ctrl_o,
    output logic     ckpt_held_o
);

  count_t     retired_q;
  logic       marker_q;
  logic       valid_q;
  logic       ready_q;
  ckpt_word_t data_q;
  logic       halt_ack_q;
  disc_cnt_t  disc_cnt_q;
  disc_cnt_t  entry_cnt_q;
  logic       live;

  // discard count of the pair
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disc_cnt_q <= '0;
    end else if (discard_i) begin
      disc_cnt_q <= disc_cnt_q + 1'b1;
    end
  end

  // port registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q <= '0;
      marker_q <= 1'b0;
      valid_q <= 1'b0;
      ready_q <= 1'b0;
      halt_ack_q <= 1'b0;
      entry_cnt_q <= '0;
    end else begin
      retired_q <= ctrl_i.retired;
      marker_q <= ctrl_i.marker;
      valid_q <= ctrl_i.ckpt_valid;
      ready_q <= ckpt_ready_i;
      halt_ack_q <= ctrl_i.halt_ack;
      entry_cnt_q <= disc_cnt_q;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= ctrl_i.ckpt_data;
  end

  // a marker or word taken in the cycle of a detection, or in the discard cycle after it, is
  // dropped here, so it cannot start an epoch or a stream of the replay
  assign live = (entry_cnt_q == disc_cnt_q) && !discard_i;

  always_comb begin
    ctrl_o = '0;
    ctrl_o.retired = retired_q;
    ctrl_o.marker = marker_q && live;
    ctrl_o.ckpt_valid = valid_q && ready_q && live;
    ctrl_o.ckpt_data = data_q;
    ctrl_o.halt_ack = halt_ack_q;
  end

  // the checkpoint store swallows the rest of a discarded stream until the core lets go, and
  // looks at every word the core sent for that
  assign ckpt_held_o = valid_q && ready_q;

  `EB_ASSERT(StaleDropped, !live |-> !ctrl_o.marker && !ctrl_o.ckpt_valid)

endmodule
