`include "eb_assert.svh"

// interrupt delivery and log of one pair
module eb_cover_irq
  import eb_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        deliver_i,
    input logic        front_i,
    input logic        cand_valid_i,
    input irq_id_t     cand_id_i,
    input epoch_view_t view_i,
    input logic        halt_i,
    input logic        fenced_i,
    input count_t      retired_main_i,
    input count_t      retired_chk_i,
    input count_t      limit_main_i,
    input count_t      limit_chk_i,
    input logic        read_behind_i,
    input logic        ent_valid_i,
    input logic        taken_inside_i,
    input logic        owed_i,
    input logic        usable_i,
    input count_t      ent_count_i,
    input logic        irq_valid_i,
    input logic        front_hold_i,
    input logic        err_i,
    input logic        err_double_i
);

  logic drop;
  logic at_boundary;
  logic front_due;

  assign drop = usable_i && !owed_i && view_i.commit
      && ((view_i.commit_count > ent_count_i) || ((view_i.commit_count == ent_count_i) && taken_inside_i));

  // a core stands at the boundary and neither core is past it
  assign at_boundary = ((retired_main_i == view_i.boundary) || (retired_chk_i == view_i.boundary))
      && (retired_main_i <= view_i.boundary) && (retired_chk_i <= view_i.boundary)
      && (limit_main_i <= view_i.boundary) && (limit_chk_i <= view_i.boundary);

  // a delivery at the boundary plus one would be decided here
  assign front_due = cand_valid_i && !ent_valid_i && view_i.running && !halt_i && !fenced_i
      && front_i && at_boundary;

  `EB_COVER(Q1DeliverAtBoundary_C, deliver_i && !front_i)
  `EB_COVER(Q2DeliverAfterFront_C, deliver_i && front_i)
  `EB_COVER(Q3DropPastCount_C, drop && (view_i.commit_count > ent_count_i))
  `EB_COVER(Q3DropTakenInside_C, drop && (view_i.commit_count == ent_count_i))
  `EB_COVER(Q4Redeliver_C, irq_valid_i && view_i.restart && owed_i)
  `EB_COVER(Q5PendingDuringHalt_C, cand_valid_i && halt_i)
  `EB_COVER(Q6FrontHold_C, front_hold_i && view_i.front)
  `EB_COVER(PendingWhileLogged_C, cand_valid_i && ent_valid_i && view_i.running)
  `EB_COVER(RasIrqDelivered_C, deliver_i && (cand_id_i == irq_id_t'(NumIrqs - 1)))
  `EB_COVER(LogCorrected_C, err_i && !err_double_i)
  `EB_COVER(LogUncorrectable_C, err_double_i)
  `EB_COVER(FencedWithEntry_C, fenced_i && ent_valid_i)

  // a boundary closed in front while a read waits behind a held request (K1)
  `EB_COVER(FrontReadWithheld_C, front_due && read_behind_i && !deliver_i)

endmodule

bind eb_irq_pair eb_cover_irq u_cover_irq (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .deliver_i     (deliver),
    .front_i       (front),
    .cand_valid_i  (cand_valid_i),
    .cand_id_i     (cand_id_i),
    .view_i        (view_i),
    .halt_i        (halt_i),
    .fenced_i      (fenced_i),
    .retired_main_i(retired_main_i),
    .retired_chk_i (retired_chk_i),
    .limit_main_i  (limit_main_i),
    .limit_chk_i   (limit_chk_i),
    .read_behind_i (read_behind_i),
    .ent_valid_i   (ent_valid_q),
    .taken_inside_i(inside_q),
    .owed_i        (owed_q),
    .usable_i      (usable),
    .ent_count_i   (ent_count),
    .irq_valid_i   (irq_valid_o),
    .front_hold_i  (front_hold_o),
    .err_i         (err_o),
    .err_double_i  (err_double_o)
);
