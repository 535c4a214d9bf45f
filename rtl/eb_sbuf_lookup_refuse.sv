`include "eb_assert.svh"

module eb_sbuf_lookup_refuse
  import eb_pkg::*;
  import eb_sbuf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // head requests in the boundary register
    input logic       [NumPairs-1:0] wr_valid_i,
    input line_addr_t [NumPairs-1:0] wr_line_i,
    input epoch_t     [NumPairs-1:0] wr_epoch_i,

    // a refusal of the deciding lookup that is applied in this cycle
    input logic    refuse_i,
    // verilator lint_off UNUSEDSIGNAL
    input lk_dec_t dec_i,
    // verilator lint_on UNUSEDSIGNAL

    input logic                port_epoch_event_i,
    input logic                epoch_event_i,
    input logic                active_change_i,
    input logic [NumPairs-1:0] may_alloc_i,
    input logic                free_valid_i,
    input set_t                free_set_i,

    output logic    [NumPairs-1:0] refused_o,
    output logic                   full_held_o,
    output logic    [NumPairs-1:0] refuse_o,
    output refuse_e [NumPairs-1:0] refuse_reason_o
);

  logic [NumPairs-1:0] refused_q;
  logic [NumPairs-1:0] refused_d;
  refuse_e [NumPairs-1:0] reason_q;
  set_t [NumPairs-1:0] set_q;
  line_addr_t [NumPairs-1:0] line_q;
  epoch_t [NumPairs-1:0] epoch_q;
  logic [NumPairs-1:0] may_alloc_q;
  logic [NumPairs-1:0] presented;
  logic quota_steady;

  for (genvar p = 0; p < NumPairs; p++) begin : g_presented
    assign presented[p] = wr_valid_i[p] && (wr_line_i[p] == line_q[p]) &&
                          (wr_epoch_i[p] == epoch_q[p]);
  end

  assign quota_steady = pair_bit(may_alloc_i, dec_i.pair) == pair_bit(may_alloc_q, dec_i.pair);

  // refusals hold until something in the set, the quota or an epoch changes
  always_comb begin
    refused_d = refused_q;
    for (int p = 0; p < NumPairs; p++) begin
      if (!presented[p] || port_epoch_event_i || epoch_event_i ||
          (may_alloc_i[p] != may_alloc_q[p]) || active_change_i ||
          (free_valid_i && (free_set_i == set_q[p]))) begin
        refused_d[p] = 1'b0;
      end
      if (refuse_i && quota_steady && !active_change_i && (dec_i.pair == pair_t'(p))) begin
        refused_d[p] = 1'b1;
      end
    end
  end

  for (genvar p = 0; p < NumPairs; p++) begin : g_refuse
    assign refuse_o[p] = refused_q[p] && presented[p];
    assign refuse_reason_o[p] = refuse_o[p] ? reason_q[p] : RefuseNone;
  end

  assign refused_o = refused_q;

  always_comb begin
    full_held_o = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      if (refused_q[p] && (reason_q[p] == RefuseSetFull)) full_held_o = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= '0;
      reason_q <= '{default: RefuseNone};
      set_q <= '0;
      line_q <= '0;
      epoch_q <= '0;
      may_alloc_q <= '0;
    end else begin
      refused_q <= refused_d;
      for (int p = 0; p < NumPairs; p++) begin
        if (refuse_i && (dec_i.pair == pair_t'(p))) begin
          reason_q[p] <= dec_i.reason;
          set_q[p] <= dec_i.set;
          line_q[p] <= {dec_i.tag, dec_i.set};
          epoch_q[p] <= dec_i.epoch;
        end
      end
      may_alloc_q <= may_alloc_i;
    end
  end

  `EB_ASSERT(RefuseHasReason, |refuse_o |-> |refused_q)

endmodule
