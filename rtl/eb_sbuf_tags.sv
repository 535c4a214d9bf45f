`include "eb_assert.svh"

module eb_sbuf_tags
  import eb_pkg::*;
  import eb_sbuf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input tag_wr_t wr_i,
    input tag_code_t [NumWays-1:0] wr_flip_i,
    input tag_code_t [NumWays-1:0] fwd_flip_i,

    // lookup port
    input  logic                     lk_re_i,
    input  set_t                     lk_set_i,
    output tag_rd_t [NumWays-1:0] lk_o,

    // fwd port
    input  logic                     fwd_re_i,
    input  set_t                     fwd_set_i,
    output tag_rd_t [NumWays-1:0] fwd_o
);

  tag_code_t wr_code;
  // verilator lint_off UNUSEDSIGNAL
  logic [EccCodeW-1:0] wr_full;
  // verilator lint_on UNUSEDSIGNAL

  // the tag is coded as a 64-bit word whose upper bits are zero and not stored
  eb_secded_enc u_enc (
      .data_i(EccDataW'(wr_i.tag)),
      .code_o(wr_full)
  );

  assign wr_code = {wr_full[EccCodeW-1-:EccSynW], wr_i.tag};

  // A read returns the array as it was before the write of the same cycle, so that write is
  // held for a cycle and laid over the read data of its set.
  logic wr_q;
  set_t wr_set_q;
  way_t wr_way_q;
  tag_code_t wr_code_q;
  set_t lk_set_q;
  set_t fwd_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= 1'b0;
      wr_set_q <= '0;
      wr_way_q <= '0;
      wr_code_q <= '0;
      lk_set_q <= '0;
      fwd_set_q <= '0;
    end else begin
      wr_q <= wr_i.valid;
      wr_set_q <= wr_i.set;
      wr_way_q <= wr_i.way;
      wr_code_q <= wr_code;
      if (lk_re_i) lk_set_q <= lk_set_i;
      if (fwd_re_i) fwd_set_q <= fwd_set_i;
    end
  end

  for (genvar w = 0; w < NumWays; w++) begin : g_way
    logic write;
    tag_code_t lk_raw;
    tag_code_t fwd_raw;
    tag_code_t lk_code;
    tag_code_t fwd_code;

    assign write = wr_i.valid && (wr_i.way == way_t'(w));

    eb_ram_1r1w #(
        .Depth(NumSets),
        .Width(TagCodeW)
    ) u_lk_ram (
        .clk_i  (clk_i),
        .we_i   (write),
        .waddr_i(wr_i.set),
        .wdata_i(wr_code ^ wr_flip_i[w]),
        .re_i   (lk_re_i),
        .raddr_i(lk_set_i),
        .rdata_o(lk_raw)
    );

    eb_ram_1r1w #(
        .Depth(NumSets),
        .Width(TagCodeW)
    ) u_fwd_ram (
        .clk_i  (clk_i),
        .we_i   (write),
        .waddr_i(wr_i.set),
        .wdata_i(wr_code ^ fwd_flip_i[w]),
        .re_i   (fwd_re_i),
        .raddr_i(fwd_set_i),
        .rdata_o(fwd_raw)
    );

    // the bypass carries the clean code, so an injected flip shows on the next read only
    assign lk_code = (wr_q && (wr_way_q == way_t'(w)) && (wr_set_q == lk_set_q)) ?
        wr_code_q : lk_raw;
    assign fwd_code = (wr_q && (wr_way_q == way_t'(w)) && (wr_set_q == fwd_set_q)) ?
        wr_code_q : fwd_raw;

    eb_sbuf_tag_dec u_lk_dec (
        .code_i(lk_code),
        .rd_o  (lk_o[w])
    );

    eb_sbuf_tag_dec u_fwd_dec (
        .code_i(fwd_code),
        .rd_o  (fwd_o[w])
    );
  end

endmodule
