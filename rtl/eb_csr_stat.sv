`include "eb_assert.svh"

module eb_csr_stat
  import eb_pkg::*;
  import eb_csr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pair_stat_t [NumPairs-1:0] pair_stat_i,

    // decoded access
    input  csr_reg_e  kind_i,
    input  pair_t     pair_i,
    input  logic      setup_i,
    input  logic      access_i,
    input  logic      write_i,
    output csr_word_t rdata_o
);

  localparam int unsigned LowW = 8;

  logic       [NumPairs-1:0][StatCntW-1:0] commits_q;
  logic       [NumPairs-1:0][StatCntW-1:0] rollbacks_q;
  logic       [NumPairs-1:0][StatCntW-1:0] drained_lo_q;
  logic       [NumPairs-1:0][StatCntW-1:0] drained_hi_q;
  logic       [NumPairs-1:0]               drained_carry_q;
  logic       [NumPairs-1:0][StatCntW-1:0] drained_latch_q;
  logic                                    lo_read_q;
  pair_t                                   lo_pair_q;
  logic       [StatCntW-1:0]               hi_snap_q;
  logic                                    hi_carry_q;
  logic       [NumPairs-1:0]               commits_c_q;
  logic       [NumPairs-1:0]               rollbacks_c_q;
  logic       [NumPairs-1:0]               drained_c_q;
  logic       [NumPairs-1:0][StatCntW-1:0] commits_now;
  logic       [NumPairs-1:0][StatCntW-1:0] rollbacks_now;
  logic       [NumPairs-1:0][StatCntW-1:0] drained_lo_now;
  logic       [NumPairs-1:0]               drained_hi_carry;

  // values of the addressed pair, selected by comparison so that no build reads past its pairs
  pair_stat_t                              sel_stat;
  logic       [StatCntW-1:0]               sel_commits;
  logic       [StatCntW-1:0]               sel_rollbacks;
  logic       [StatCntW-1:0]               sel_drained_lo;
  logic       [StatCntW-1:0]               sel_drained_hi;
  logic                                    sel_hi_carry;
  logic       [StatCntW-1:0]               sel_latch;

  // the pair events only feed the counters
  logic                                    unused_events;

  assign unused_events = ^{sel_stat.commit, sel_stat.rollback, sel_stat.drained};

  always_comb begin
    sel_stat       = '0;
    sel_commits    = '0;
    sel_rollbacks  = '0;
    sel_drained_lo = '0;
    sel_drained_hi = '0;
    sel_hi_carry   = 1'b0;
    sel_latch      = '0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_i == pair_t'(p)) begin
        sel_stat       = pair_stat_i[p];
        sel_commits    = commits_now[p];
        sel_rollbacks  = rollbacks_now[p];
        sel_drained_lo = drained_lo_now[p];
        sel_drained_hi = drained_hi_q[p];
        sel_hi_carry   = drained_hi_carry[p];
        sel_latch      = drained_latch_q[p];
      end
    end
  end

  always_comb begin
    rdata_o = '0;
    unique case (kind_i)
      RegPairStatus: begin
        rdata_o[0]            = sel_stat.enabled;
        rdata_o[1]            = sel_stat.fenced;
        rdata_o[2]            = sel_stat.halted;
        rdata_o[3]            = sel_stat.restoring;
        rdata_o[7:4]          = sel_stat.epoch;
        rdata_o[9:8]          = sel_stat.retries;
        rdata_o[16+:LineCntW] = sel_stat.lines;
      end
      RegPairCommits:   rdata_o = sel_commits;
      RegPairRollbacks: rdata_o = sel_rollbacks;
      RegPairDrainedLo: rdata_o = sel_drained_lo;
      RegPairDrainedHi: rdata_o = sel_latch;
      default:          rdata_o = '0;
    endcase
  end

  // The low byte takes the event, and its carry reaches the bits above in the next cycle, so no
  // carry runs from an event through a whole word. A read adds the carry still on its way.
  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      commits_now[p] = {
        commits_q[p][StatCntW-1:LowW] + (StatCntW - LowW)'(commits_c_q[p]), commits_q[p][LowW-1:0]
      };
      rollbacks_now[p] = {
        rollbacks_q[p][StatCntW-1:LowW] + (StatCntW - LowW)'(rollbacks_c_q[p]),
        rollbacks_q[p][LowW-1:0]
      };
      drained_lo_now[p] = {
        drained_lo_q[p][StatCntW-1:LowW] + (StatCntW - LowW)'(drained_c_q[p]),
        drained_lo_q[p][LowW-1:0]
      };
      drained_hi_carry[p] = drained_carry_q[p] ||
                            (drained_c_q[p] && (&drained_lo_q[p][StatCntW-1:LowW]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commits_q       <= '0;
      rollbacks_q     <= '0;
      drained_lo_q    <= '0;
      drained_hi_q    <= '0;
      commits_c_q     <= '0;
      rollbacks_c_q   <= '0;
      drained_c_q     <= '0;
      drained_carry_q <= '0;
      drained_latch_q <= '0;
    end else begin
      for (int p = 0; p < NumPairs; p++) begin
        {commits_c_q[p], commits_q[p][LowW-1:0]} <=
            (LowW + 1)'(commits_q[p][LowW-1:0]) + (LowW + 1)'(pair_stat_i[p].commit);
        commits_q[p][StatCntW-1:LowW] <=
            commits_q[p][StatCntW-1:LowW] + (StatCntW - LowW)'(commits_c_q[p]);
        {rollbacks_c_q[p], rollbacks_q[p][LowW-1:0]} <=
            (LowW + 1)'(rollbacks_q[p][LowW-1:0]) + (LowW + 1)'(pair_stat_i[p].rollback);
        rollbacks_q[p][StatCntW-1:LowW] <=
            rollbacks_q[p][StatCntW-1:LowW] + (StatCntW - LowW)'(rollbacks_c_q[p]);
        {drained_c_q[p], drained_lo_q[p][LowW-1:0]} <=
            (LowW + 1)'(drained_lo_q[p][LowW-1:0]) + (LowW + 1)'(pair_stat_i[p].drained);
        drained_lo_q[p][StatCntW-1:LowW] <=
            drained_lo_q[p][StatCntW-1:LowW] + (StatCntW - LowW)'(drained_c_q[p]);
        drained_carry_q[p] <= drained_c_q[p] && (&drained_lo_q[p][StatCntW-1:LowW]);
        drained_hi_q[p] <= drained_hi_q[p] + StatCntW'(drained_carry_q[p]);
      end
      for (int p = 0; p < NumPairs; p++) begin
        if (access_i && lo_read_q && (lo_pair_q == pair_t'(p))) begin
          drained_latch_q[p] <= hi_snap_q + StatCntW'(hi_carry_q);
        end
      end
    end
  end

  // high word taken with the low read at setup and latched in the access phase, to keep the
  // address decode off the latch enables
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lo_read_q  <= 1'b0;
      lo_pair_q  <= '0;
      hi_snap_q  <= '0;
      hi_carry_q <= 1'b0;
    end else if (setup_i) begin
      lo_read_q  <= !write_i && (kind_i == RegPairDrainedLo);
      lo_pair_q  <= pair_i;
      hi_snap_q  <= sel_drained_hi;
      hi_carry_q <= sel_hi_carry;
    end
  end

  `EB_ASSERT(low_read_is_read, access_i && lo_read_q |-> !write_i)

endmodule
