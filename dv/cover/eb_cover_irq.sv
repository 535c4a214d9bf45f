`include "eb_assert.svh"

// interrupt delivery and log of one pair
module eb_cover_irq
  import eb_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        deliver,
    input logic        front,
    input logic        cand_valid_i,
    input irq_id_t     cand_id_i,
    input epoch_view_t view_i,
    input logic        halt_i,
    input logic        fenced_i,
    input logic        ent_valid,
    input logic        taken_inside,
    input logic        owed,
    input logic        usable,
    input count_t      ent_count,
    input logic        irq_valid_o,
    input logic        front_hold_o,
    input logic        err_o,
    input logic        err_double_o
);

  logic drop;

  assign drop = usable && !owed && view_i.commit
      && ((view_i.commit_count > ent_count) || ((view_i.commit_count == ent_count) && taken_inside));

  `EB_COVER(Q1DeliverAtBoundary_C, deliver && !front)
  `EB_COVER(Q2DeliverAfterFront_C, deliver && front)
  `EB_COVER(Q3DropPastCount_C, drop && (view_i.commit_count > ent_count))
  `EB_COVER(Q3DropTakenInside_C, drop && (view_i.commit_count == ent_count))
  `EB_COVER(Q4Redeliver_C, irq_valid_o && view_i.restart && owed)
  `EB_COVER(Q5PendingDuringHalt_C, cand_valid_i && halt_i)
  `EB_COVER(Q6FrontHold_C, front_hold_o && view_i.front)
  `EB_COVER(PendingWhileLogged_C, cand_valid_i && ent_valid && view_i.running)
  `EB_COVER(RasIrqDelivered_C, deliver && (cand_id_i == irq_id_t'(NumIrqs - 1)))
  `EB_COVER(LogCorrected_C, err_o && !err_double_o)
  `EB_COVER(LogUncorrectable_C, err_double_o)
  `EB_COVER(FencedWithEntry_C, fenced_i && ent_valid)

endmodule

bind eb_irq_pair eb_cover_irq u_cover_irq (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .deliver     (deliver),
    .front       (front),
    .cand_valid_i(cand_valid_i),
    .cand_id_i   (cand_id_i),
    .view_i      (view_i),
    .halt_i      (halt_i),
    .fenced_i    (fenced_i),
    .ent_valid   (ent_valid_q),
    .taken_inside(inside_q),
    .owed        (owed_q),
    .usable      (usable),
    .ent_count   (ent_count),
    .irq_valid_o (irq_valid_o),
    .front_hold_o(front_hold_o),
    .err_o       (err_o),
    .err_double_o(err_double_o)
);
