`include "eb_assert.svh"

module eb_compare_sig
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // control port taps of one core
    input logic       marker_i,
    input count_t     count_i,
    input epoch_t     epoch_i,
    input logic       word_valid_i,
    input ckpt_word_t word_i,

    // completed epoch: marker count and stream signature (the crc times x^-64)
    output logic       res_valid_o,
    output epoch_t     res_epoch_o,
    output count_t     res_count_o,
    output ckpt_word_t res_crc_o,
    input  logic       res_ready_i,
    output logic       busy_o
);

  // crc-64/ecma-182, msb first, zero initial value, no final xor
  localparam ckpt_word_t CrcPoly = 64'h42F0_E1EB_A9EA_3693;
  localparam int unsigned WordCntW = $clog2(CkptWords + 1);
  localparam int unsigned MarkW = EpochW + CountW;
  localparam int unsigned ResW = EpochW + CountW + CkptWordW;
  localparam int unsigned BitW = $clog2(CkptWordW);

  function automatic ckpt_word_t crc_step(ckpt_word_t crc, ckpt_word_t data);
    ckpt_word_t next;
    logic       feedback;
    next = crc;
    for (int i = CkptWordW - 1; i >= 0; i--) begin
      feedback = next[CkptWordW-1] ^ data[i];
      next     = {next[CkptWordW-2:0], 1'b0};
      if (feedback) begin
        next = next ^ CrcPoly;
      end
    end
    return next;
  endfunction

  // bits of a value that make up one bit of the value times x^64
  function automatic ckpt_word_t shift_row(logic [BitW-1:0] bit_index);
    ckpt_word_t row;
    ckpt_word_t column;
    for (int unsigned i = 0; i < CkptWordW; i++) begin
      column = crc_step(ckpt_word_t'(1) << i, '0);
      row[i] = column[bit_index];
    end
    return row;
  endfunction

  logic       [WordCntW-1:0] word_cnt_q;
  ckpt_word_t                sig_q;
  ckpt_word_t                sig_shift;
  ckpt_word_t                sig_next;
  logic                      last_word;
  logic                      word_take;

  logic                      mark_valid;
  logic       [   MarkW-1:0] mark_data;
  // verilator lint_off UNUSEDSIGNAL
  // read by assertions only
  logic                      mark_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic       [         1:0] mark_cnt;
  // verilator lint_off UNUSEDSIGNAL
  // read by assertions only
  logic                      res_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic       [         1:0] res_cnt;
  logic       [    ResW-1:0] res_data;

  // the control port registers sit right in front, so the crc follows them in the same cycle
  logic marker;
  logic word_valid;

  assign marker = marker_i && !flush_i;
  assign word_valid = word_valid_i && !flush_i;

  // words that arrive with no marker waiting are the rest of a stream that a discard cut off
  assign word_take = word_valid && (mark_valid || marker);
  assign last_word = word_take && (word_cnt_q == WordCntW'(CkptWords - 1));

  // signature
  // sig_q holds the running crc times x^-64, so the crc is sig_q times x^64 and a word is one xor
  // away from the register. Multiplying by x^64 is one-to-one, so two results compare equal
  // exactly when their crcs do, and the results are kept in this form.
  for (genvar b = 0; b < CkptWordW; b++) begin : g_shift
    localparam ckpt_word_t Row = shift_row(BitW'(b));
    assign sig_shift[b] = ^(sig_q & Row);
  end

  assign sig_next = sig_shift ^ word_i;

  // markers waiting for their stream
  eb_fifo #(
      .Width(MarkW),
      .Depth(2)
  ) u_marks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_valid_i(marker),
      .push_data_i ({epoch_i, count_i}),
      .push_ready_o(mark_push_ready),
      .pop_valid_o (mark_valid),
      .pop_data_o  (mark_data),
      .pop_ready_i (last_word),
      .count_o     (mark_cnt)
  );

  // completed epochs waiting for the other core
  eb_fifo #(
      .Width(ResW),
      .Depth(2)
  ) u_results (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_valid_i(last_word && mark_valid),
      .push_data_i ({mark_data, sig_next}),
      .push_ready_o(res_push_ready),
      .pop_valid_o (res_valid_o),
      .pop_data_o  (res_data),
      .pop_ready_i (res_ready_i && !flush_i),
      .count_o     (res_cnt)
  );

  assign {res_epoch_o, res_count_o, res_crc_o} = res_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_cnt_q <= '0;
      sig_q      <= '0;
    end else if (flush_i) begin
      word_cnt_q <= '0;
      sig_q      <= '0;
    end else if (word_take) begin
      word_cnt_q <= last_word ? '0 : word_cnt_q + 1'b1;
      sig_q      <= last_word ? '0 : sig_next;
    end
  end

  assign busy_o = marker || word_valid || (word_cnt_q != '0) || (mark_cnt != '0)
      || (res_cnt != '0);

  `EB_ASSERT(a_mark_room, marker |-> mark_push_ready)
  `EB_ASSERT(a_res_room, last_word |-> res_push_ready)
  `EB_ASSERT(a_stream_has_marker, last_word |-> mark_valid)

endmodule
