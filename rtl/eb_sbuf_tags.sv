`include "eb_assert.svh"

module eb_sbuf_tags
  import eb_pkg::*;
  import eb_sbuf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input tag_wr_t                  wr_i,
    input tag_code_t [ NumWays-1:0] wr_flip_i,
    input tag_code_t [ NumWays-1:0] fwd_flip_i,
    input line_t     [NumLines-1:0] lines_i,

    // lookup port
    input  logic                   lk_re_i,
    input  set_t                   lk_set_i,
    output tag_rd_t  [NumWays-1:0] lk_o,
    output tag_err_t               lk_err_o,

    // fwd port
    input  logic                   fwd_re_i,
    input  set_t                   fwd_set_i,
    output tag_rd_t  [NumWays-1:0] fwd_o,
    output tag_err_t               fwd_err_o
);

  localparam int unsigned LkRam = 0;
  localparam int unsigned FwdRam = 1;
  localparam int unsigned NumRams = 2;

  // corrected tags of one set waiting for their write-back
  typedef struct packed {
    logic                            valid;
    set_t                            set;
    way_mask_t                       ways;
    tag_t [NumWays-1:0]              tag;
    logic [NumWays-1:0][EccSynW-1:0] syndrome;
    pair_t [NumWays-1:0]             owner;
  } wb_t;

  logic [NumRams-1:0] re;
  set_t [NumRams-1:0] rd_set;
  set_t [NumRams-1:0] rd_set_q;
  tag_code_t [NumRams-1:0][NumWays-1:0] flip;
  tag_code_t [NumRams-1:0][NumWays-1:0] raw;
  tag_rd_t [NumRams-1:0][NumWays-1:0] rd;
  logic [NumRams-1:0][NumWays-1:0] we;
  set_t [NumRams-1:0] waddr;
  tag_code_t [NumRams-1:0][NumWays-1:0] wdata;
  tag_err_t [NumRams-1:0] err;

  assign re = {fwd_re_i, lk_re_i};
  assign rd_set = {fwd_set_i, lk_set_i};
  assign flip = {fwd_flip_i, wr_flip_i};
  assign lk_o = rd[LkRam];
  assign fwd_o = rd[FwdRam];
  assign lk_err_o = err[LkRam];
  assign fwd_err_o = err[FwdRam];

  // allocation code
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

  // A read returns the array as it was before the write of the same cycle, so an allocation is
  // held for a cycle and laid over the read data of its set. A write-back leaves the decoded tag
  // as it was, so it needs no bypass.
  logic wr_q;
  set_t wr_set_q;
  way_t wr_way_q;
  tag_code_t wr_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= 1'b0;
      wr_set_q <= '0;
      wr_way_q <= '0;
      wr_code_q <= '0;
    end else begin
      wr_q <= wr_i.valid;
      wr_set_q <= wr_i.set;
      wr_way_q <= wr_i.way;
      wr_code_q <= wr_code;
    end
  end

  // live ways and owners by set, so that each port reads a set with one select
  way_mask_t [NumSets-1:0] set_live;
  pair_t [NumSets-1:0][NumWays-1:0] set_owner;

  always_comb begin
    for (int s = 0; s < NumSets; s++) begin
      for (int w = 0; w < NumWays; w++) begin
        set_live[s][w]  = lines_i[line_index(set_t'(s), way_t'(w))].state != LnFree;
        set_owner[s][w] = lines_i[line_index(set_t'(s), way_t'(w))].owner;
      end
    end
  end

  for (genvar r = 0; r < NumRams; r++) begin : g_port
    logic rd_q;
    set_t set_q;
    wb_t wb_q;
    wb_t wb_d;
    way_mask_t rd_live;
    way_mask_t wb_live;
    way_mask_t found;
    logic wb_port;
    way_mask_t wb_write;
    way_mask_t wb_done;
    way_mask_t written_q;
    set_t written_set_q;
    tag_code_t [NumWays-1:0] wb_code;
    tag_err_t err_d;
    tag_err_t err_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_q  <= 1'b0;
        set_q <= '0;
      end else begin
        rd_q <= re[r];
        if (re[r]) set_q <= rd_set[r];
      end
    end

    assign rd_set_q[r] = set_q;

    assign rd_live = set_live[set_q];
    assign wb_live = set_live[wb_q.set];

    // An allocation keeps the port, and a write-back in its set goes with it in the other ways.
    // Allocations take only free ways, so a way that is still live has not been reallocated.
    assign wb_port = !wr_i.valid || (wr_i.set == wb_q.set);
    assign wb_write = (wb_q.valid && wb_port) ? (wb_q.ways & wb_live) : '0;

    // A way freed since its read is done as well, because its word is written again at its next
    // allocation. A way that lost the port waits and takes in later reads of its set.
    assign wb_done = wb_q.valid ? (wb_write | (wb_q.ways & ~wb_live)) : '0;

    for (genvar w = 0; w < NumWays; w++) begin : g_code
      logic alloc;
      // verilator lint_off UNUSEDSIGNAL
      logic [EccCodeW-1:0] full;
      // verilator lint_on UNUSEDSIGNAL

      eb_secded_enc u_wb_enc (
          .data_i(EccDataW'(wb_q.tag[w])),
          .code_o(full)
      );

      assign wb_code[w] = {full[EccCodeW-1-:EccSynW], wb_q.tag[w]};
      assign alloc = wr_i.valid && (wr_i.way == way_t'(w));
      assign we[r][w] = alloc || wb_write[w];
      assign wdata[r][w] = alloc ? (wr_code ^ flip[r][w]) : wb_code[w];
    end

    assign waddr[r] = wr_i.valid ? wr_i.set : wb_q.set;

    // Corrected ways of a fresh read. A way written back in this cycle or the last was read
    // before that write, so it is left out to avoid a second record.
    always_comb begin
      for (int w = 0; w < NumWays; w++) begin
        found[w] = rd_q && rd[r][w].corr && !rd[r][w].uncorr && rd_live[w] &&
            !(wb_done[w] && (wb_q.set == set_q)) &&
            !(written_q[w] && (written_set_q == set_q));
      end
    end

    // waiting ways first, and a read of another set meanwhile is dropped to be found again
    always_comb begin
      way_mask_t keep;
      keep = wb_q.ways & ~wb_done;
      wb_d = wb_q;
      wb_d.ways = keep;
      if (keep == '0) wb_d.set = set_q;
      if ((keep == '0) || (wb_q.set == set_q)) begin
        for (int w = 0; w < NumWays; w++) begin
          if (found[w] && !keep[w]) begin
            wb_d.ways[w] = 1'b1;
            wb_d.tag[w] = rd[r][w].tag;
            wb_d.syndrome[w] = rd[r][w].syndrome;
            wb_d.owner[w] = set_owner[set_q][w];
          end
        end
      end
      wb_d.valid = wb_d.ways != '0;
    end

    // one record per corrected word, the lowest way in front
    always_comb begin
      int unsigned count;
      err_d = '0;
      count = 0;
      for (int w = NumWays - 1; w >= 0; w--) begin
        if (wb_done[w]) begin
          count++;
          err_d.valid = 1'b1;
          err_d.corrected = 1'b1;
          err_d.pair = wb_q.owner[w];
          err_d.line = {wb_q.tag[w], wb_q.set};
          err_d.syndrome = wb_q.syndrome[w];
        end
      end
      err_d.multi = count > 1;
      err_d.corr_cnt = ($bits(err_d.corr_cnt))'(count);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wb_q <= '0;
        written_q <= '0;
        written_set_q <= '0;
        err_q <= '0;
      end else begin
        wb_q <= wb_d;
        written_q <= wb_write;
        written_set_q <= wb_q.set;
        err_q <= err_d;
      end
    end

    assign err[r] = err_q;

    `EB_ASSERT(WriteBackNotAllocWay, wr_i.valid |-> !wb_write[wr_i.way])
    `EB_ASSERT(WriteBackInAllocSet, wr_i.valid && (wb_write != '0) |-> wr_i.set == wb_q.set)
  end

  for (genvar w = 0; w < NumWays; w++) begin : g_way
    tag_code_t lk_code;
    tag_code_t fwd_code;

    eb_ram_1r1w #(
        .Depth(NumSets),
        .Width(TagCodeW)
    ) u_lk_ram (
        .clk_i  (clk_i),
        .we_i   (we[LkRam][w]),
        .waddr_i(waddr[LkRam]),
        .wdata_i(wdata[LkRam][w]),
        .re_i   (lk_re_i),
        .raddr_i(lk_set_i),
        .rdata_o(raw[LkRam][w])
    );

    eb_ram_1r1w #(
        .Depth(NumSets),
        .Width(TagCodeW)
    ) u_fwd_ram (
        .clk_i  (clk_i),
        .we_i   (we[FwdRam][w]),
        .waddr_i(waddr[FwdRam]),
        .wdata_i(wdata[FwdRam][w]),
        .re_i   (fwd_re_i),
        .raddr_i(fwd_set_i),
        .rdata_o(raw[FwdRam][w])
    );

    // the bypass carries the clean code, so an injected flip shows on the next read only
    assign lk_code = (wr_q && (wr_way_q == way_t'(w)) && (wr_set_q == rd_set_q[LkRam])) ?
        wr_code_q : raw[LkRam][w];
    assign fwd_code = (wr_q && (wr_way_q == way_t'(w)) && (wr_set_q == rd_set_q[FwdRam])) ?
        wr_code_q : raw[FwdRam][w];

    eb_sbuf_tag_dec u_lk_dec (
        .code_i(lk_code),
        .rd_o  (rd[LkRam][w])
    );

    eb_sbuf_tag_dec u_fwd_dec (
        .code_i(fwd_code),
        .rd_o  (rd[FwdRam][w])
    );
  end

endmodule
