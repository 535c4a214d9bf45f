`include "eb_assert.svh"

module eb_compare_fifo
  import eb_pkg::*;
#(
    parameter  int unsigned Width = 64,
    parameter  int unsigned Depth = 32,
    localparam int unsigned CntW  = $clog2(Depth + 1),
    localparam int unsigned PtrW  = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // push side, the caller keeps count_o below Depth
    input  logic             push_valid_i,
    input  logic [Width-1:0] push_data_i,
    output logic [ CntW-1:0] count_o,

    // one-shot bit flip in the next pushed entry
    input  logic       inj_valid_i,
    input  logic       inj_double_i,
    input  logic [6:0] inj_bit_i,
    output logic       inj_done_o,

    // decoded head
    output logic             pop_valid_o,
    output logic [Width-1:0] pop_data_o,
    input  logic             pop_ready_i,

    // ecc outcome of an entry leaving the ram
    output logic               ecc_valid_o,
    output logic               ecc_double_o,
    output logic [EccSynW-1:0] ecc_syndrome_o,
    output logic [  Width-1:0] ecc_data_o
);

  localparam int unsigned Words = (Width + EccDataW - 1) / EccDataW;
  localparam int unsigned PadW = Words * EccDataW;
  localparam int unsigned RamW = Width + Words * EccSynW;
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueCntW = $clog2(QueueDepth + 1);

  logic [     PtrW-1:0]               wr_ptr_q;
  logic [     PtrW-1:0]               rd_ptr_q;
  logic [     CntW-1:0]               ram_cnt_q;
  logic [     CntW-1:0]               count_q;
  logic                               inflight_q;
  logic                               fetch;
  logic                               pop;
  logic                               push;

  logic [     PadW-1:0]               push_pad;
  logic [    Words-1:0][EccCodeW-1:0] push_code;
  logic [     RamW-1:0]               push_store;
  logic [     RamW-1:0]               flip_mask;
  logic [     RamW-1:0]               rd_store;
  logic [     PadW-1:0]               rd_pad;
  // verilator lint_off UNUSEDSIGNAL
  // zero padding of the last word
  logic [     PadW-1:0]               rd_fixed;
  // verilator lint_on UNUSEDSIGNAL
  logic [    Words-1:0]               word_single;
  logic [    Words-1:0]               word_double;
  logic [    Words-1:0][ EccSynW-1:0] word_syndrome;
  logic [  EccSynW-1:0]               first_syndrome;

  logic [QueueCntW-1:0]               queue_cnt;
  // verilator lint_off UNUSEDSIGNAL
  // read by assertions only
  logic                               queue_push_ready;
  // verilator lint_on UNUSEDSIGNAL

  assign push = push_valid_i && !flush_i;
  assign pop = pop_valid_o && pop_ready_i;

  // encode, the zero padding of the last word is not stored
  assign push_pad = PadW'(push_data_i);

  for (genvar w = 0; w < Words; w++) begin : g_enc
    eb_secded_enc u_enc (
        .data_i(push_pad[w*EccDataW+:EccDataW]),
        .code_o(push_code[w])
    );
    assign push_store[Width+w*EccSynW+:EccSynW] = push_code[w][EccCodeW-1:EccDataW];
  end

  assign push_store[Width-1:0] = push_data_i;

  // injection hits code word 0 only
  logic [6:0] inj_pos;
  logic [6:0] inj_pos2;

  assign inj_pos  = (inj_bit_i >= 7'(EccCodeW)) ? inj_bit_i - 7'(EccCodeW) : inj_bit_i;
  assign inj_pos2 = (inj_pos == 7'(EccCodeW - 1)) ? '0 : inj_pos + 7'd1;

  function automatic int unsigned store_index(logic [6:0] pos);
    return (pos < 7'(EccDataW)) ? 32'(pos) : Width + 32'(pos) - EccDataW;
  endfunction

  always_comb begin
    flip_mask = '0;
    if (inj_valid_i) begin
      flip_mask[store_index(inj_pos)] = 1'b1;
      if (inj_double_i) begin
        flip_mask[store_index(inj_pos2)] = 1'b1;
      end
    end
  end

  // storage
  eb_ram_1r1w #(
      .Depth(Depth),
      .Width(RamW)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (push),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_store ^ flip_mask),
      .re_i   (fetch),
      .raddr_i(rd_ptr_q),
      .rdata_o(rd_store)
  );

  // prefetch into the head queue, counting the entry in flight
  always_comb begin
    logic [QueueCntW:0] held;
    held  = (QueueCntW + 1)'(queue_cnt) + (QueueCntW + 1)'(inflight_q) - (QueueCntW + 1)'(pop);
    fetch = (ram_cnt_q != '0) && (held < (QueueCntW + 1)'(QueueDepth)) && !flush_i;
  end

  // decode
  assign rd_pad = PadW'(rd_store[Width-1:0]);

  for (genvar w = 0; w < Words; w++) begin : g_dec
    eb_secded_dec u_dec (
        .code_i    ({rd_store[Width+w*EccSynW+:EccSynW], rd_pad[w*EccDataW+:EccDataW]}),
        .data_o    (rd_fixed[w*EccDataW+:EccDataW]),
        .syndrome_o(word_syndrome[w]),
        .single_o  (word_single[w]),
        .double_o  (word_double[w])
    );
  end

  always_comb begin
    first_syndrome = '0;
    for (int w = Words - 1; w >= 0; w--) begin
      if (word_single[w] || word_double[w]) begin
        first_syndrome = word_syndrome[w];
      end
    end
  end

  eb_fifo #(
      .Width(Width),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_valid_i(inflight_q && !flush_i),
      .push_data_i (rd_fixed[Width-1:0]),
      .push_ready_o(queue_push_ready),
      .pop_valid_o (pop_valid_o),
      .pop_data_o  (pop_data_o),
      .pop_ready_i (pop_ready_i && !flush_i),
      .count_o     (queue_cnt)
  );

  // pointers and counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      ram_cnt_q  <= '0;
      count_q    <= '0;
      inflight_q <= 1'b0;
    end else if (flush_i) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      ram_cnt_q  <= '0;
      count_q    <= '0;
      inflight_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PtrW'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (fetch) begin
        rd_ptr_q <= (rd_ptr_q == PtrW'(Depth - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      ram_cnt_q  <= ram_cnt_q + CntW'(push) - CntW'(fetch);
      count_q    <= count_q + CntW'(push) - CntW'(pop);
      inflight_q <= fetch;
    end
  end

  assign count_o = count_q;

  // ecc report and injection done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_valid_o    <= 1'b0;
      ecc_double_o   <= 1'b0;
      ecc_syndrome_o <= '0;
      ecc_data_o     <= '0;
      inj_done_o     <= 1'b0;
    end else begin
      ecc_valid_o <= inflight_q && !flush_i && ((|word_single) || (|word_double));
      inj_done_o  <= push && inj_valid_i;
      if (inflight_q) begin
        ecc_double_o   <= |word_double;
        ecc_syndrome_o <= first_syndrome;
        ecc_data_o     <= rd_fixed[Width-1:0];
      end
    end
  end

  `EB_ASSERT_INIT(a_width, Width > EccDataW)
  `EB_ASSERT(a_no_overflow, push_valid_i |-> count_q < CntW'(Depth))
  `EB_ASSERT(a_queue_room, inflight_q && !flush_i |-> queue_push_ready)
  `EB_ASSERT(a_ram_count, ram_cnt_q <= count_q)
  `EB_ASSERT(a_pop_hold, pop_valid_o && !pop_ready_i && !flush_i |=> pop_valid_o)

endmodule
