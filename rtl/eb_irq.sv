`include "eb_assert.svh"

module eb_irq
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // wired inputs and their routing
    input logic       [NumIrqs-1:0] irq_i,
    input irq_route_t [NumIrqs-1:0] route_i,

    // ras interrupt, delivered with the id of the last input
    input logic  ras_irq_i,
    input pair_t ras_pair_i,

    // pair and core state
    input epoch_view_t [NumPairs-1:0] view_i,
    input logic        [NumPairs-1:0] restart_next_i,
    input logic        [NumPairs-1:0] active_i,
    input logic        [NumPairs-1:0] halt_i,
    input logic        [NumPairs-1:0] fenced_i,
    input count_t      [NumCores-1:0] retired_i,
    input count_t      [NumCores-1:0] limit_i,
    input logic        [NumPairs-1:0] read_behind_i,

    // delivery to the pairs
    output logic    [NumPairs-1:0] irq_valid_o,
    output irq_id_t [NumPairs-1:0] irq_id_o,
    output count_t  [NumPairs-1:0] irq_count_o,
    output logic    [NumPairs-1:0] irq_close_o,
    output logic    [NumPairs-1:0] front_hold_o,

    // log errors
    input  inj_cfg_t                inj_i,
    output logic                    inj_done_o,
    output err_evt_t                ecc_o,
    output logic     [NumPairs-1:0] fatal_o
);

  localparam int unsigned IdCodeW = IrqIdW + EccSynW;
  localparam int unsigned LogW = EccCodeW + IdCodeW;
  localparam int unsigned BitPosW = 7;
  localparam irq_id_t RasId = irq_id_t'(NumIrqs - 1);
  localparam int unsigned LogFlagBit = AddrW - 1;

  // rising edges, found between two registers so that no input reaches the pending logic. The
  // inputs count as low during reset, so an input high in the first cycle after the release is
  // an edge.
  logic [NumIrqs-1:0] irq_in_q;
  logic [NumIrqs-1:0] irq_prev_q;
  logic [NumIrqs-1:0] rise;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_in_q   <= '0;
      irq_prev_q <= '0;
    end else begin
      irq_in_q   <= irq_i;
      irq_prev_q <= irq_in_q;
    end
  end

  assign rise = irq_in_q & ~irq_prev_q;

  // pending inputs with the pair taken at their edge
  logic    [ NumIrqs-1:0] pend_q;
  pair_t   [ NumIrqs-1:0] pend_pair_q;
  logic    [NumPairs-1:0] ras_pend_q;
  logic    [ NumIrqs-1:0] arrive;
  logic    [ NumIrqs-1:0] clear;
  logic    [NumPairs-1:0] ras_clear;
  logic    [NumPairs-1:0] take;
  logic    [NumPairs-1:0] cand_valid_q;
  logic    [NumPairs-1:0] cand_ras_q;
  irq_id_t [NumPairs-1:0] cand_id_q;

  always_comb begin
    clear = '0;
    for (int p = 0; p < NumPairs; p++) begin
      ras_clear[p] = take[p] && cand_ras_q[p];
      if (take[p] && !cand_ras_q[p]) begin
        clear[cand_id_q[p]] = 1'b1;
      end
    end
    for (int i = 0; i < NumIrqs; i++) begin
      arrive[i] = rise[i] && route_i[i].en;
    end
  end

  // a second edge while pending is merged into the pending interrupt. An edge that acts in the
  // cycle that takes its input is a new interrupt, so it sets the input again with its own route.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
      pend_pair_q <= '0;
      ras_pend_q <= '0;
    end else begin
      pend_q <= (pend_q & ~clear) | arrive;
      for (int i = 0; i < NumIrqs; i++) begin
        if (arrive[i] && (!pend_q[i] || clear[i])) begin
          pend_pair_q[i] <= route_i[i].pair;
        end
      end
      for (int p = 0; p < NumPairs; p++) begin
        ras_pend_q[p] <= (ras_irq_i && (ras_pair_i == pair_t'(p))) || (ras_pend_q[p] && !ras_clear[p]);
      end
    end
  end

  // candidate of each pair, the ras interrupt first, then the lowest input
  for (genvar p = 0; p < NumPairs; p++) begin : g_cand
    logic    [NumIrqs-1:0] mine;
    logic                  found;
    irq_id_t               first;

    for (genvar i = 0; i < NumIrqs; i++) begin : g_mine
      assign mine[i] = pend_q[i] && (pend_pair_q[i] == pair_t'(p));
    end

    eb_find_first #(
        .Width(NumIrqs)
    ) u_first (
        .vec_i  (mine),
        .valid_o(found),
        .idx_o  (first)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cand_valid_q[p] <= 1'b0;
        cand_ras_q[p] <= 1'b0;
        cand_id_q[p] <= '0;
      end else begin
        cand_valid_q[p] <= ras_pend_q[p] || found;
        cand_ras_q[p] <= ras_pend_q[p];
        cand_id_q[p] <= ras_pend_q[p] ? RasId : first;
      end
    end
  end

  // injection mask over the stored bits of one entry
  logic [ BitPosW-1:0] inj_pos;
  logic [ BitPosW-1:0] inj_pos_next;
  logic [    LogW-1:0] inj_mask;
  logic                inj_double;
  logic                inj_armed;
  logic                inj_used_q;
  logic                inj_done_q;
  logic [NumPairs-1:0] inj_hit;

  always_comb begin
    inj_pos = (inj_i.bit_pos >= BitPosW'(LogW)) ? inj_i.bit_pos - BitPosW'(LogW) : inj_i.bit_pos;
    inj_pos_next = (inj_pos == BitPosW'(LogW - 1)) ? '0 : inj_pos + 1'b1;
    for (int b = 0; b < LogW; b++) begin
      inj_mask[b] = (inj_pos == BitPosW'(b)) || (inj_i.double_bit && (inj_pos_next == BitPosW'(b)));
    end
  end

  // two flips land in one word unless they straddle the end of the count or the id word
  assign inj_double = inj_i.double_bit && (inj_pos != BitPosW'(EccCodeW - 1))
      && (inj_pos != BitPosW'(LogW - 1));

  assign inj_armed = inj_i.arm && (inj_i.target == InjIrqLog) && !inj_used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_used_q <= 1'b0;
      inj_done_q <= 1'b0;
    end else begin
      inj_done_q <= |inj_hit;
      if (|inj_hit) begin
        inj_used_q <= 1'b1;
      end else if (!inj_i.arm) begin
        inj_used_q <= 1'b0;
      end
    end
  end

  assign inj_done_o = inj_done_q;

  // pairs
  logic [NumPairs-1:0]              err;
  logic [NumPairs-1:0]              err_double;
  logic [NumPairs-1:0]              err_multi;
  logic [NumPairs-1:0]              err_extra;
  logic [NumPairs-1:0]              err_word;
  logic [NumPairs-1:0][EccSynW-1:0] err_syndrome;
  logic [NumPairs-1:0]              serve;

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    eb_irq_pair u_pair (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .cand_valid_i  (cand_valid_q[p] && active_i[p]),
        .cand_id_i     (cand_id_q[p]),
        .take_o        (take[p]),
        .view_i        (view_i[p]),
        .restart_next_i(restart_next_i[p]),
        .halt_i        (halt_i[p]),
        .fenced_i      (fenced_i[p]),
        .retired_main_i(retired_i[2*p]),
        .retired_chk_i (retired_i[2*p+1]),
        .limit_main_i  (limit_i[2*p]),
        .limit_chk_i   (limit_i[2*p+1]),
        .read_behind_i (read_behind_i[p]),
        .inj_armed_i   (inj_armed && (inj_i.pair == pair_t'(p))),
        .inj_mask_i    (inj_mask),
        .inj_double_i  (inj_double),
        .inj_hit_o     (inj_hit[p]),
        .err_o         (err[p]),
        .err_double_o  (err_double[p]),
        .err_multi_o   (err_multi[p]),
        .err_extra_o   (err_extra[p]),
        .err_word_o    (err_word[p]),
        .err_syndrome_o(err_syndrome[p]),
        .serve_i       (serve[p]),
        .fatal_o       (fatal_o[p]),
        .irq_valid_o   (irq_valid_o[p]),
        .irq_id_o      (irq_id_o[p]),
        .irq_count_o   (irq_count_o[p]),
        .irq_close_o   (irq_close_o[p]),
        .front_hold_o  (front_hold_o[p])
    );
  end

  // the log errors of one pair are reported and repaired a cycle, lowest pair first; the others
  // keep their errors until served
  err_evt_t ecc_d;
  err_evt_t ecc_q;

  always_comb begin
    logic found;
    found = 1'b0;
    serve = '0;
    ecc_d = '0;
    for (int p = 0; p < NumPairs; p++) begin
      if (!found && err[p]) begin
        found = 1'b1;
        serve[p] = 1'b1;
        ecc_d.valid = 1'b1;
        ecc_d.kind = ErrIoLogEcc;
        ecc_d.pair = pair_t'(p);
        ecc_d.addr = addr_t'(err_word[p]);
        ecc_d.addr[LogFlagBit] = 1'b1;
        ecc_d.syndrome = err_syndrome[p];
        ecc_d.corrected = !err_double[p];
        ecc_d.multi = err_multi[p];
        ecc_d.corr_extra = ErrCntW'(err_extra[p]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_q <= '0;
    end else begin
      ecc_q <= ecc_d;
    end
  end

  assign ecc_o = ecc_q;

  // the log has one entry per pair, so the core field of an injection is not used
  logic unused;
  assign unused = inj_i.core;

  `EB_ASSERT(TakenWasPending, (|clear) |-> ((clear & ~pend_q) == '0))
  `EB_ASSERT(RasTakenWasPending, (|ras_clear) |-> ((ras_clear & ~ras_pend_q) == '0))
  `EB_ASSERT(EdgeAtTakePending, (|(arrive & clear)) |=> ((~pend_q & $past(arrive & clear)) == '0))
  `EB_ASSERT(InjOnce, inj_done_o |=> !inj_done_o)
  `EB_ASSERT(EccKnown, !$isunknown(ecc_o.valid))
  // a restart also replays the log of a pair disabled meanwhile, since its cores resume
  for (genvar p = 0; p < NumPairs; p++) begin : g_check
    `EB_ASSERT(NoDeliveryInactive, irq_valid_o[p] |-> $past(active_i[p]) || view_i[p].restart)
  end

endmodule
