`include "eb_assert.svh"

module eb_compare_ckpt
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // control port taps
    input ctrl_in_t ctrl_main_i,
    input ctrl_in_t ctrl_chk_i,
    input logic     ckpt_ready_main_i,
    input logic     ckpt_ready_chk_i,
    input epoch_t   epoch_main_i,
    input epoch_t   epoch_chk_i,

    // a result of each core taken together, one core ahead of the other, which one, and a word
    // taken from the core behind
    output logic pair_o,
    output logic uneven_o,
    output logic main_ahead_o,
    output logic word_paired_o,

    // result of the last pair, done for one cycle after it is taken
    output logic   done_o,
    output logic   valid_o,
    output epoch_t epoch_o,
    output logic   count_eq_o,
    output logic   crc_eq_o
);

  logic             sig_main_valid;
  epoch_t           sig_main_epoch;
  count_t           sig_main_count;
  ckpt_word_t       sig_main_crc;
  logic             sig_main_busy;
  logic             sig_chk_valid;
  epoch_t           sig_chk_epoch;
  count_t           sig_chk_count;
  ckpt_word_t       sig_chk_crc;
  logic             sig_chk_busy;
  logic             sig_pair;
  logic       [1:0] boot_q;
  logic             mark_main;
  logic             mark_chk;

  // reset-state markers
  // a core released from reset before this block pulses its count-0 marker while the block is
  // still in reset, so the first checkpoint word after reset stands for a marker not seen
  assign mark_main = rst_ni && (ctrl_main_i.marker || (boot_q[0] && ctrl_main_i.ckpt_valid));
  assign mark_chk  = rst_ni && (ctrl_chk_i.marker || (boot_q[1] && ctrl_chk_i.ckpt_valid));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_q <= '1;
    end else begin
      if (ctrl_main_i.marker || ctrl_main_i.ckpt_valid) begin
        boot_q[0] <= 1'b0;
      end
      if (ctrl_chk_i.marker || ctrl_chk_i.ckpt_valid) begin
        boot_q[1] <= 1'b0;
      end
    end
  end

  eb_compare_sig u_sig_main (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .marker_i    (mark_main),
      .count_i     (ctrl_main_i.retired),
      .epoch_i     (epoch_main_i),
      .word_valid_i(ctrl_main_i.ckpt_valid),
      .word_i      (ctrl_main_i.ckpt_data),
      .res_valid_o (sig_main_valid),
      .res_epoch_o (sig_main_epoch),
      .res_count_o (sig_main_count),
      .res_crc_o   (sig_main_crc),
      .res_ready_i (sig_pair),
      .busy_o      (sig_main_busy)
  );

  eb_compare_sig u_sig_chk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .marker_i    (mark_chk),
      .count_i     (ctrl_chk_i.retired),
      .epoch_i     (epoch_chk_i),
      .word_valid_i(ctrl_chk_i.ckpt_valid),
      .word_i      (ctrl_chk_i.ckpt_data),
      .res_valid_o (sig_chk_valid),
      .res_epoch_o (sig_chk_epoch),
      .res_count_o (sig_chk_count),
      .res_crc_o   (sig_chk_crc),
      .res_ready_i (sig_pair),
      .busy_o      (sig_chk_busy)
  );

  assign sig_pair = sig_main_valid && sig_chk_valid;

  logic   sig_done_q;
  logic   sig_valid_q;
  epoch_t sig_epoch_q;
  logic   sig_count_eq_q;
  logic   sig_crc_eq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sig_done_q     <= 1'b0;
      sig_valid_q    <= 1'b0;
      sig_epoch_q    <= '0;
      sig_count_eq_q <= 1'b0;
      sig_crc_eq_q   <= 1'b0;
    end else if (flush_i) begin
      sig_done_q     <= 1'b0;
      sig_valid_q    <= 1'b0;
      sig_epoch_q    <= '0;
      sig_count_eq_q <= 1'b0;
      sig_crc_eq_q   <= 1'b0;
    end else begin
      sig_done_q <= sig_pair;
      if (sig_pair) begin
        sig_valid_q    <= 1'b1;
        sig_epoch_q    <= sig_main_epoch;
        sig_count_eq_q <= (sig_main_count == sig_chk_count) && (sig_main_epoch == sig_chk_epoch);
        sig_crc_eq_q   <= (sig_main_crc == sig_chk_crc);
      end
    end
  end

  // a core is also ahead while its result waits for a core that is still inside its stream
  logic main_ahead;
  logic chk_ahead;
  logic main_word;
  logic chk_word;

  assign main_ahead = (sig_main_busy && !sig_chk_busy) || (sig_main_valid && !sig_chk_valid);
  assign chk_ahead  = (sig_chk_busy && !sig_main_busy) || (sig_chk_valid && !sig_main_valid);

  // words taken, in step with the signature taps
  assign main_word = ctrl_main_i.ckpt_valid && !flush_i;
  assign chk_word  = ctrl_chk_i.ckpt_valid && !flush_i;

  assign pair_o = sig_pair;
  assign uneven_o = main_ahead || chk_ahead;
  assign main_ahead_o = main_ahead;
  assign word_paired_o = (main_word && chk_ahead) || (chk_word && main_ahead);
  assign done_o = sig_done_q;
  assign valid_o = sig_valid_q;
  assign epoch_o = sig_epoch_q;
  assign count_eq_o = sig_count_eq_q;
  assign crc_eq_o = sig_crc_eq_q;

  // verilator lint_off UNUSEDSIGNAL
  // halt_ack is not needed here, and the words come in already taken
  logic [3:0] unused;
  // verilator lint_on UNUSEDSIGNAL

  assign unused = {ctrl_main_i.halt_ack, ctrl_chk_i.halt_ack, ckpt_ready_main_i, ckpt_ready_chk_i};

  `EB_ASSERT(a_done_after_pair, done_o |-> valid_o)
  `EB_ASSERT(a_pair_both_valid, pair_o |-> sig_main_valid && sig_chk_valid)
  `EB_ASSERT(a_ahead_uneven, main_ahead_o |-> uneven_o)

endmodule
