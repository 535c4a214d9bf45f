`include "eb_assert.svh"

module eb_fwd_err
  import eb_pkg::*;
#(
    parameter int unsigned NumTrk = MgrReads
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumTrk-1:0] trk_alloc_i,

    // manager beat of this cycle, with the pair and address of its read
    input logic      rsp_valid_i,
    input logic      rsp_deny_i,
    input trk_t      rsp_tag_i,
    input axi_resp_e rsp_resp_i,
    input pair_t     rsp_pair_i,
    input addr_t     rsp_addr_i,

    output err_evt_t err_o
);

  logic     [NumTrk-1:0] seen_q;
  logic                  fail;
  err_evt_t              err_d;
  err_evt_t              err_q;

  // the drain answers a read that its firewall refused with slverr and records it itself
  assign fail = rsp_valid_i && !rsp_deny_i && !seen_q[rsp_tag_i] &&
                ((rsp_resp_i == RespSlvErr) || (rsp_resp_i == RespDecErr));

  always_comb begin
    err_d = '0;
    if (fail) begin
      err_d.valid = 1'b1;
      err_d.kind  = ErrMgrResp;
      err_d.pair  = rsp_pair_i;
      err_d.addr  = rsp_addr_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
      err_q  <= '0;
    end else begin
      err_q <= err_d;
      for (int t = 0; t < NumTrk; t++) begin
        if (trk_alloc_i[t]) begin
          seen_q[t] <= 1'b0;
        end else if (fail && (rsp_tag_i == trk_t'(t))) begin
          seen_q[t] <= 1'b1;
        end
      end
    end
  end

  assign err_o = err_q;

  `EB_ASSERT(OneRecordPerRead, fail |-> !seen_q[rsp_tag_i])

endmodule
