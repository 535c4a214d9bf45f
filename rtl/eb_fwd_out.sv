`include "eb_assert.svh"

module eb_fwd_out
  import eb_pkg::*;
#(
    parameter  int unsigned Depth = 4,
    localparam int unsigned CntW  = $clog2(Depth + 1),
    localparam int unsigned RespW = $bits(axi_resp_e)
) (
    input logic clk_i,
    input logic rst_ni,

    // beat read from the data rams in the cycle before
    input logic                         rd_valid_i,
    input pair_t                        rd_pair_i,
    input core_id_t                     rd_id_i,
    input logic                         rd_gen_i,
    input logic                         rd_last_i,
    input logic                         rd_hit_i,
    input beat_idx_t                    rd_beat_i,
    input line_mask_t                   ov_mask_i,
    input line_data_t                   ov_data_i,
    input logic       [RespW+DataW-1:0] mem_rdata_i,

    input logic [NumPairs-1:0] discard_i,

    // read responses per pair
    output logic    [NumPairs-1:0]           rsp_valid_o,
    output rd_rsp_t [NumPairs-1:0]           rsp_o,
    input  logic    [NumPairs-1:0]           rsp_ready_i,
    output logic    [NumPairs-1:0][CntW-1:0] count_o
);

  logic    [NumPairs-1:0] push;
  logic    [NumPairs-1:0] push_ready;
  logic    [NumPairs-1:0] valid;
  logic    [NumPairs-1:0] pop;
  rd_rsp_t                merged;

  // byte merge of the overlay over the manager data
  always_comb begin
    strb_t     beat_mask;
    data_t     beat_data;
    data_t     mem_data;
    axi_resp_e mem_resp;

    beat_mask = ov_mask_i[rd_beat_i*StrbW+:StrbW];
    beat_data = ov_data_i[rd_beat_i*DataW+:DataW];
    mem_data  = rd_hit_i ? '0 : mem_rdata_i[DataW-1:0];

    for (int b = 0; b < StrbW; b++) begin
      merged.data[8*b+:8] = beat_mask[b] ? beat_data[8*b+:8] : mem_data[8*b+:8];
    end
    merged.id = rd_id_i;
    mem_resp  = axi_resp_e'(mem_rdata_i[DataW+:RespW]);
    if (rd_hit_i) begin
      merged.resp = RespOkay;
    end else if ((mem_resp == RespSlvErr) || (mem_resp == RespDecErr)) begin
      merged.resp = RespSlvErr;
    end else begin
      merged.resp = mem_resp;
    end
    merged.last = rd_last_i;
    merged.gen  = rd_gen_i;
  end

  // one queue per pair, emptied at its discard
  for (genvar p = 0; p < NumPairs; p++) begin : gen_out
    assign push[p] = rd_valid_i && (rd_pair_i == pair_t'(p)) && !discard_i[p];
    assign pop[p]  = valid[p] && rsp_ready_i[p] && !discard_i[p];

    eb_fifo #(
        .Width($bits(rd_rsp_t)),
        .Depth(Depth)
    ) u_out (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (discard_i[p]),
        .push_valid_i(push[p]),
        .push_data_i (merged),
        .push_ready_o(push_ready[p]),
        .pop_valid_o (valid[p]),
        .pop_data_o  (rsp_o[p]),
        .pop_ready_i (pop[p]),
        .count_o     (count_o[p])
    );

    assign rsp_valid_o[p] = valid[p] && !discard_i[p];
  end

  `EB_ASSERT(OutNeverFull, (push & ~push_ready) == '0)

endmodule
