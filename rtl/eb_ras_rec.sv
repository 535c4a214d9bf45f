`include "eb_assert.svh"

module eb_ras_rec
  import eb_pkg::*;
#(
    parameter int unsigned CorrW = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // errors of this source in one cycle
    input logic                     hit_i,
    input logic                     multi_i,
    input ras_evt_t                 evt_i,
    input logic     [    CorrW-1:0] corr_i,
    input logic     [RasStampW-1:0] stamp_i,

    // register access, the read value is that of reg_i; the write strobes of this record come
    // from registers, one for each written byte
    input  logic                    wr_status_i,
    input  logic     [         3:0] wr_count_i,
    input  logic     [         1:0] wr_bucket_i,
    input  logic                    rd_time_lo_i,
    input  ras_reg_e                reg_i,
    input  logic     [ApbDataW-1:0] wdata_i,
    output logic     [ApbDataW-1:0] rdata_o,

    // count threshold or bucket limit reached in the last cycle
    output logic irq_o
);

  localparam int unsigned CntW = 16;
  localparam int unsigned LimitW = 8;
  localparam int unsigned LeakW = 8;
  localparam int unsigned LeakStepW = 8;
  localparam int unsigned TimerW = LeakW + LeakStepW;
  localparam int unsigned HalfW = RasStampW / 2;

  typedef logic [CntW-1:0] cnt_t;

  // record
  logic                     valid_q;
  logic                     valid_d;
  logic                     overflow_q;
  logic                     overflow_d;
  ras_evt_t                 evt_q;
  logic     [RasStampW-1:0] stamp_q;
  logic     [    HalfW-1:0] stamp_hi_q;
  logic                     take;

  // counts and bucket
  cnt_t                     count_q;
  cnt_t                     count_d;
  cnt_t                     count_base;
  cnt_t                     threshold_q;
  cnt_t                     threshold_d;
  cnt_t                     level_q;
  cnt_t                     level_d;
  logic     [   LimitW-1:0] limit_q;
  logic     [   LimitW-1:0] limit_d;
  logic     [    LeakW-1:0] leak_q;
  logic     [    LeakW-1:0] leak_d;
  logic     [   TimerW-1:0] timer_q;
  logic     [   TimerW-1:0] timer_d;
  logic                     leak_now;
  logic                     due_q;
  logic                     due_d;
  logic                     below_count_q;
  logic                     below_count_d;
  logic                     below_limit_q;
  logic                     below_limit_d;

  // register writes
  logic     [ ApbDataW-1:0] count_word;
  logic     [ ApbDataW-1:0] bucket_word;
  logic     [ ApbDataW-1:0] count_next;
  logic     [          1:0] clear;

  assign clear       = wr_status_i ? wdata_i[1:0] : '0;
  assign count_word  = {threshold_q, count_q};
  assign bucket_word = {leak_q, limit_q, level_q};

  always_comb begin
    for (int b = 0; b < ApbDataW / 8; b++) begin
      count_next[8*b+:8] = wr_count_i[b] ? wdata_i[8*b+:8] : count_word[8*b+:8];
    end
  end

  // first error kept, later ones only mark the overflow
  always_comb begin
    valid_d    = valid_q && !clear[0];
    overflow_d = overflow_q && !clear[1];
    take       = 1'b0;
    if (hit_i) begin
      if (!valid_d) begin
        take       = 1'b1;
        valid_d    = 1'b1;
        overflow_d = multi_i;
      end else begin
        overflow_d = 1'b1;
      end
    end
  end

  // corrected count, saturating
  always_comb begin
    logic [CntW:0] sum;
    count_base = count_next[CntW-1:0];
    threshold_d = count_next[ApbDataW-1:CntW];
    sum = {1'b0, count_base} + (CntW + 1)'(corr_i);
    count_d = sum[CntW] ? '1 : sum[CntW-1:0];
    below_count_d = (corr_i != '0) && (threshold_d != '0) && (count_base < threshold_d);
  end

  // leaky bucket, the timer runs while the level is above zero
  always_comb begin
    logic [CntW+1:0] sum;
    limit_d = wr_bucket_i[0] ? wdata_i[CntW+:LimitW] : limit_q;
    leak_d = wr_bucket_i[1] ? wdata_i[CntW+LimitW+:LeakW] : leak_q;
    leak_now = (level_q != '0) && (leak_q != '0) && due_q;
    sum = (CntW + 2)'(level_q) + (CntW + 2)'(corr_i) - (CntW + 2)'(leak_now);
    level_d = sum[CntW] ? '1 : sum[CntW-1:0];
    if (leak_now || (level_q == '0) || (leak_q == '0)) begin
      timer_d = '0;
    end else begin
      timer_d = timer_q + 1'b1;
    end
    // the leak compare is made a cycle ahead, on the next timer and leak
    due_d = (TimerW + 1)'(timer_d) + 1'b1 >= (TimerW + 1)'({leak_d, LeakStepW'(0)});
    below_limit_d = (corr_i != '0) && (limit_d != '0) && (level_q < CntW'(limit_d));
  end

  // the interrupt compares the new count and level in the cycle after they are written, with
  // the flags of the cycle that wrote them, so the adders and the compares are never in series
  assign irq_o = (below_count_q && (count_q >= threshold_q)) ||
                 (below_limit_q && (level_q >= CntW'(limit_q)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= 1'b0;
      overflow_q    <= 1'b0;
      evt_q         <= '0;
      stamp_q       <= '0;
      stamp_hi_q    <= '0;
      count_q       <= '0;
      threshold_q   <= '0;
      level_q       <= '0;
      limit_q       <= '0;
      leak_q        <= '0;
      timer_q       <= '0;
      due_q         <= 1'b1;
      below_count_q <= 1'b0;
      below_limit_q <= 1'b0;
    end else begin
      valid_q       <= valid_d;
      overflow_q    <= overflow_d;
      count_q       <= count_d;
      threshold_q   <= threshold_d;
      level_q       <= level_d;
      limit_q       <= limit_d;
      leak_q        <= leak_d;
      timer_q       <= timer_d;
      due_q         <= due_d;
      below_count_q <= below_count_d;
      below_limit_q <= below_limit_d;
      if (take) begin
        evt_q   <= evt_i;
        stamp_q <= stamp_i;
      end
      if (rd_time_lo_i) begin
        stamp_hi_q <= stamp_q[RasStampW-1:HalfW];
      end
    end
  end

  // read value
  always_comb begin
    rdata_o = '0;
    unique case (reg_i)
      RecStatus: begin
        rdata_o[0]   = valid_q;
        rdata_o[1]   = overflow_q;
        rdata_o[3:2] = evt_q.sev;
        rdata_o[8:4] = evt_q.kind;
      end
      RecAddrLo: rdata_o = evt_q.addr[ApbDataW-1:0];
      RecAddrHi: rdata_o = ApbDataW'(evt_q.addr[AddrW-1:ApbDataW]);
      RecSyndrome: rdata_o = ApbDataW'(evt_q.syndrome);
      RecTimeLo: rdata_o = stamp_q[HalfW-1:0];
      RecTimeHi: rdata_o = stamp_hi_q;
      RecCount: rdata_o = count_word;
      RecBucket: rdata_o = bucket_word;
      default: rdata_o = '0;
    endcase
  end

  `EB_ASSERT(OverflowNeedsError, !overflow_q ##1 overflow_q |-> $past(hit_i))
  `EB_ASSERT(RecordFrozen, valid_q && !hit_i && !wr_status_i |=> $stable(evt_q) && $stable(stamp_q))
  `EB_ASSERT(LevelMoves, level_q != '1 |=> (level_q <= $past(level_q) + CntW'($past(corr_i))))
  `EB_ASSERT(TimerIdleAtZero, level_q == '0 |-> timer_q == '0)
  `EB_ASSERT(DueMatchesTimer,
             due_q == ((TimerW + 1)'(timer_q) + 1'b1 >= (TimerW + 1)'({leak_q, LeakStepW'(0)})))
  `EB_ASSERT_KNOWN(IrqKnown, irq_o)

endmodule
