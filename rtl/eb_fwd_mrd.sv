`include "eb_assert.svh"

module eb_fwd_mrd
  import eb_pkg::*;
#(
    parameter int unsigned NumTrk = MgrReads,
    localparam int unsigned QueueCntW = $clog2(NumTrk + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // a tracker whose overlay does not cover its read
    input logic  push_i,
    input pair_t push_pair_i,
    input trk_t  push_tag_i,

    // fields of the tracker at the head of each pair's queue
    output trk_t       [NumPairs-1:0] head_tag_o,
    input  line_addr_t [NumPairs-1:0] head_line_i,
    input  beat_idx_t  [NumPairs-1:0] head_first_i,
    input  beat_idx_t  [NumPairs-1:0] head_last_i,

    // manager reads through the drain
    output logic     [NumPairs-1:0] mrd_valid_o,
    output mrd_req_t [NumPairs-1:0] mrd_o,
    input  logic     [NumPairs-1:0] mrd_ready_i,
    output logic     [  NumTrk-1:0] issue_o,

    input logic [NumPairs-1:0] discard_i
);

  localparam int unsigned MaxSize = $clog2(StrbW);

  logic     [NumPairs-1:0]                mq_push;
  logic     [NumPairs-1:0]                mq_push_ready;
  logic     [NumPairs-1:0]                mq_valid;
  trk_t     [NumPairs-1:0]                mq_head;
  logic     [NumPairs-1:0]                mq_pop;
  // verilator lint_off UNUSEDSIGNAL
  // every queue holds all trackers, so its count is not needed
  logic     [NumPairs-1:0][QueueCntW-1:0] mq_count;
  // verilator lint_on UNUSEDSIGNAL
  logic     [NumPairs-1:0]                mrd_valid_q;
  mrd_req_t [NumPairs-1:0]                mrd_q;
  logic     [NumPairs-1:0]                mrd_issue;

  for (genvar p = 0; p < NumPairs; p++) begin : gen_mrd
    assign mq_push[p] = push_i && (push_pair_i == pair_t'(p));
    assign mrd_issue[p] = mrd_valid_o[p] && mrd_ready_i[p];
    assign mq_pop[p] = mq_valid[p] && !discard_i[p] && (!mrd_valid_q[p] || mrd_issue[p]);

    eb_fifo #(
        .Width(MgrTrkW),
        .Depth(NumTrk)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (discard_i[p]),
        .push_valid_i(mq_push[p]),
        .push_data_i (push_tag_i),
        .push_ready_o(mq_push_ready[p]),
        .pop_valid_o (mq_valid[p]),
        .pop_data_o  (mq_head[p]),
        .pop_ready_i (mq_pop[p]),
        .count_o     (mq_count[p])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mrd_valid_q[p] <= 1'b0;
      end else if (discard_i[p]) begin
        mrd_valid_q[p] <= 1'b0;
      end else if (!mrd_valid_q[p] || mrd_issue[p]) begin
        mrd_valid_q[p] <= mq_valid[p];
      end
    end

    // a whole-line wrap is read as one aligned increment
    always_ff @(posedge clk_i) begin
      if (mq_pop[p]) begin
        mrd_q[p].addr  <= {head_line_i[p], head_first_i[p], BeatOffW'(0)};
        mrd_q[p].len   <= 8'(head_last_i[p] - head_first_i[p]);
        mrd_q[p].size  <= 3'(MaxSize);
        mrd_q[p].burst <= BurstIncr;
        mrd_q[p].tag   <= mq_head[p];
      end
    end

    assign head_tag_o[p] = mq_head[p];
    assign mrd_valid_o[p] = mrd_valid_q[p] && !discard_i[p];
    assign mrd_o[p] = mrd_q[p];
  end

  always_comb begin
    issue_o = '0;
    for (int p = 0; p < NumPairs; p++) begin
      if (mrd_issue[p]) begin
        issue_o[mrd_q[p].tag] = 1'b1;
      end
    end
  end

  for (genvar p = 0; p < NumPairs; p++) begin : gen_checks
    `EB_ASSERT(QueueNeverFull, mq_push[p] |-> mq_push_ready[p])
    `EB_ASSERT(MrdHeld,
               mrd_valid_o[p] && !mrd_ready_i[p] && !discard_i[p] ##1 !discard_i[p] |->
               mrd_valid_o[p] && $stable(
                   mrd_o[p]
               ))
  end
endmodule
