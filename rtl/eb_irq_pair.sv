`include "eb_assert.svh"

module eb_irq_pair
  import eb_pkg::*;
#(
    localparam int unsigned IdCodeW = IrqIdW + EccSynW,
    localparam int unsigned LogW    = EccCodeW + IdCodeW
) (
    input logic clk_i,
    input logic rst_ni,

    // highest-priority pending interrupt of the pair
    input  logic    cand_valid_i,
    input  irq_id_t cand_id_i,
    output logic    take_o,

    // epoch state of the pair and its cores
    input epoch_view_t view_i,
    input logic        restart_next_i,
    input logic        halt_i,
    input logic        fenced_i,
    input count_t      retired_main_i,
    input count_t      retired_chk_i,
    input count_t      limit_main_i,
    input count_t      limit_chk_i,
    input logic        read_behind_i,

    // error injection into the next log write
    input  logic            inj_armed_i,
    input  logic [LogW-1:0] inj_mask_i,
    input  logic            inj_double_i,
    output logic            inj_hit_o,

    // log ecc, reported and repaired when served
    output logic               err_o,
    output logic               err_double_o,
    output logic               err_multi_o,
    output logic               err_extra_o,
    output logic               err_word_o,
    output logic [EccSynW-1:0] err_syndrome_o,
    input  logic               serve_i,
    output logic               fatal_o,

    // delivery towards both cores and the epoch unit
    output logic    irq_valid_o,
    output irq_id_t irq_id_o,
    output count_t  irq_count_o,
    output logic    irq_close_o,
    output logic    front_hold_o
);

  localparam int unsigned IdPadW = EccDataW - IrqIdW;

  typedef logic [EccCodeW-1:0] count_code_t;
  typedef logic [IdCodeW-1:0] id_code_t;

  // log entry, stored as two secded words; the id word keeps only its id and check bits
  logic ent_valid_q, ent_valid_d;
  count_code_t count_code_q, count_code_d;
  id_code_t id_code_q, id_code_d;

  // replay and take tracking of the entry
  logic owed_q, owed_d;
  logic main_seen_q, main_seen_d;
  logic inside_q, inside_d;
  logic chk_seen_q, chk_seen_d;
  logic blocked_q, blocked_d;

  // delivery registers
  logic irq_valid_q, irq_valid_d;
  irq_id_t irq_id_q, irq_id_d;
  count_t irq_count_q, irq_count_d;
  logic close_q, close_d;
  logic take_q;
  logic fatal_q, fatal_d;

  // boundary plus one, one cycle behind the view
  count_t                 bnd_prev_q;
  logic    [  CountW/2:0] bnd_lo_inc_q;
  logic    [CountW/2-1:0] bnd_hi_inc_q;
  count_t                 bnd_inc;
  logic                   bnd_front_q;

  // entry read
  logic    [EccDataW-1:0] count_data;
  logic    [ EccSynW-1:0] count_syn;
  logic                   count_single;
  logic                   count_double;
  logic                   count_err;
  logic    [EccDataW-1:0] id_data;
  logic    [ EccSynW-1:0] id_syn;
  logic                   id_single;
  logic                   id_double;
  logic                   id_err;
  count_t                 ent_count;
  irq_id_t                ent_id;
  logic                   usable;

  eb_secded_dec u_count_dec (
      .code_i    (count_code_q),
      .data_o    (count_data),
      .syndrome_o(count_syn),
      .single_o  (count_single),
      .double_o  (count_double)
  );

  eb_secded_dec u_id_dec (
      .code_i    ({id_code_q[IdCodeW-1:IrqIdW], IdPadW'(0), id_code_q[IrqIdW-1:0]}),
      .data_o    (id_data),
      .syndrome_o(id_syn),
      .single_o  (id_single),
      .double_o  (id_double)
  );

  // the corrected entry is registered every cycle, so the compares below start at a flop; a
  // write bypasses the decoders
  count_t  ent_count_q;
  irq_id_t ent_id_q;

  assign ent_count = ent_count_q;
  assign ent_id = ent_id_q;
  // both words are checked and repaired together, so one report carries the more severe word,
  // the count word at equal severity, and counts a corrected error of the other word as extra
  assign count_err = count_single || count_double;
  assign id_err = id_single || id_double;
  assign err_o = ent_valid_q && (count_err || id_err);
  assign err_double_o = ent_valid_q && (count_double || id_double);
  assign err_multi_o = ent_valid_q && count_err && id_err;
  assign err_extra_o = err_multi_o && (err_word_o ? count_single : id_single);
  assign err_word_o = !count_err || (id_double && !count_double);
  assign err_syndrome_o = err_word_o ? id_syn : count_syn;

  // whether the entry can be used is registered, so that no decoder lies on the paths to the
  // cores and the epoch unit; a new entry is unusable only when the injection put both of its
  // flips into one word
  logic usable_q, usable_d;

  assign usable = usable_q;

  // delivery at the boundary of the oldest open epoch once a core stands at it; waiting for a
  // core there, rather than delivering at the close, covers a close that is lowered again by
  // an early end at wfi
  count_t bnd;
  count_t new_count;
  logic   front;
  logic   at_bnd;
  logic   below;
  logic   inc_ok;
  logic   deliver;

  // the counts come through the control port registers, a cycle behind the limits and the
  // restart, so they are read against the limits of their own cycle
  count_t limit_main_prev_q;
  count_t limit_chk_prev_q;
  logic   restart_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_main_prev_q <= '0;
      limit_chk_prev_q <= '0;
      restart_prev_q <= 1'b0;
    end else begin
      limit_main_prev_q <= limit_main_i;
      limit_chk_prev_q <= limit_chk_i;
      restart_prev_q <= view_i.restart;
    end
  end

  assign bnd = view_i.boundary;
  assign front = view_i.front || bnd_front_q;
  assign at_bnd = (retired_main_i == bnd) || (retired_chk_i == bnd);
  assign below = (limit_main_i <= bnd) && (limit_chk_i <= bnd)
      && (limit_main_prev_q <= bnd) && (limit_chk_prev_q <= bnd)
      && (retired_main_i <= bnd) && (retired_chk_i <= bnd);
  // a core that has a read queued or presented behind the request held at the boundary may
  // already have presented the instruction at b + 1, so the interrupt then waits for a later
  // boundary
  assign inc_ok = !front || ((bnd_prev_q == bnd) && !read_behind_i);
  assign new_count = front ? bnd_inc : bnd;

  // the boundary plus one is formed from two halves, each incremented on its own and joined
  // by the carry of the low half
  assign bnd_inc = {
    bnd_lo_inc_q[CountW/2] ? bnd_hi_inc_q : bnd_prev_q[CountW-1:CountW/2],
    bnd_lo_inc_q[CountW/2-1:0]
  };
  assign deliver = view_i.running && !view_i.restart && !restart_prev_q && !halt_i && cand_valid_i
      && !take_q && !ent_valid_q && !blocked_q && at_bnd && below && inc_ok;
  assign take_o = deliver;

  // log write, with the injection applied to the stored bits; the words of a delivery are
  // encoded every cycle, so the decision to deliver only selects them
  logic [EccCodeW-1:0] count_enc;
  logic [EccCodeW-1:0] id_enc;
  logic [EccCodeW-1:0] count_fix;
  logic [EccCodeW-1:0] id_fix;
  logic [    LogW-1:0] wr_mask;

  assign inj_hit_o = deliver && inj_armed_i;
  assign wr_mask   = inj_hit_o ? inj_mask_i : '0;

  eb_secded_enc u_count_enc (
      .data_i(EccDataW'(new_count)),
      .code_o(count_enc)
  );

  eb_secded_enc u_id_enc (
      .data_i(EccDataW'(cand_id_i)),
      .code_o(id_enc)
  );

  // a repair encodes the entry registered from the decoders in the last cycle, which holds the
  // same corrected value and keeps the decoders and encoders apart
  eb_secded_enc u_count_fix (
      .data_i(EccDataW'(ent_count_q)),
      .code_o(count_fix)
  );

  eb_secded_enc u_id_fix (
      .data_i(EccDataW'(ent_id_q)),
      .code_o(id_fix)
  );

  always_comb begin
    ent_valid_d = ent_valid_q;
    count_code_d = count_code_q;
    id_code_d = id_code_q;
    owed_d = owed_q;
    main_seen_d = main_seen_q;
    inside_d = inside_q;
    chk_seen_d = chk_seen_q;
    blocked_d = blocked_q;
    irq_valid_d = 1'b0;
    irq_id_d = irq_id_q;
    irq_count_d = irq_count_q;
    fatal_d = 1'b0;

    // take of the entry by each core, seen from the counts; the counts of the restart cycle
    // and of the cycle after it are still those from before the rollback
    if (usable && !owed_q && view_i.running && !view_i.restart && !restart_prev_q) begin
      if (!main_seen_q && (retired_main_i >= ent_count)) begin
        main_seen_d = 1'b1;
        inside_d = (retired_main_i != ent_count) || (limit_main_prev_q > ent_count);
      end
      if (!chk_seen_q && (retired_chk_i >= ent_count)) begin
        chk_seen_d = 1'b1;
      end
    end

    // the entry goes with the commit of the epoch whose checkpoint holds the take
    if (usable && !owed_q && view_i.commit
        && ((view_i.commit_count > ent_count)
            || ((view_i.commit_count == ent_count) && inside_q))) begin
      ent_valid_d = 1'b0;
    end

    // new delivery
    if (deliver) begin
      ent_valid_d = 1'b1;
      count_code_d = count_enc ^ wr_mask[EccCodeW-1:0];
      id_code_d = {id_enc[EccCodeW-1:EccDataW], cand_id_i} ^ wr_mask[LogW-1:EccCodeW];
      irq_valid_d = 1'b1;
      irq_id_d = cand_id_i;
      irq_count_d = new_count;
      main_seen_d = retired_main_i == new_count;
      inside_d = 1'b0;
      chk_seen_d = retired_chk_i == new_count;
    end

    // repair of a corrected word, or the loss of the entry
    if (serve_i) begin
      if (err_double_o) begin
        ent_valid_d = 1'b0;
        owed_d = 1'b0;
        blocked_d = 1'b1;
        fatal_d = 1'b1;
      end else begin
        count_code_d = count_fix;
        id_code_d = {id_fix[EccCodeW-1:EccDataW], ent_id_q};
      end
    end

    // a rollback owes the entry to the restart, which delivers it again
    if (halt_i) begin
      owed_d = ent_valid_d;
      main_seen_d = 1'b0;
      inside_d = 1'b0;
      chk_seen_d = 1'b0;
      if (usable) begin
        irq_id_d = ent_id;
        irq_count_d = ent_count;
      end
    end else if (view_i.restart) begin
      owed_d = 1'b0;
    end

    if (fenced_i) begin
      ent_valid_d = 1'b0;
      owed_d = 1'b0;
      main_seen_d = 1'b0;
      inside_d = 1'b0;
      chk_seen_d = 1'b0;
      blocked_d = 1'b0;
    end

    if (deliver) begin
      usable_d = ent_valid_d && !(inj_hit_o && inj_double_i);
    end else begin
      usable_d = ent_valid_d && (serve_i || !err_double_o);
    end
  end

  // pending interrupts close the open epoch, also while the log is full; the cycles after a
  // take are skipped because the candidate still shows the interrupt just delivered
  assign close_d = cand_valid_i && view_i.running && !deliver && !take_q && !blocked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_valid_q <= 1'b0;
      count_code_q <= '0;
      id_code_q <= '0;
      owed_q <= 1'b0;
      main_seen_q <= 1'b0;
      inside_q <= 1'b0;
      chk_seen_q <= 1'b0;
      blocked_q <= 1'b0;
      ent_count_q <= '0;
      ent_id_q <= '0;
      usable_q <= 1'b0;
      irq_valid_q <= 1'b0;
      irq_id_q <= '0;
      irq_count_q <= '0;
      close_q <= 1'b0;
      take_q <= 1'b0;
      fatal_q <= 1'b0;
      bnd_prev_q <= '0;
      bnd_lo_inc_q <= (CountW / 2 + 1)'(1);
      bnd_hi_inc_q <= '0;
      bnd_front_q <= 1'b0;
    end else begin
      ent_valid_q <= ent_valid_d;
      count_code_q <= count_code_d;
      id_code_q <= id_code_d;
      owed_q <= owed_d;
      main_seen_q <= main_seen_d;
      inside_q <= inside_d;
      chk_seen_q <= chk_seen_d;
      blocked_q <= blocked_d;
      ent_count_q <= deliver ? new_count : count_data;
      ent_id_q <= deliver ? cand_id_i : id_data[IrqIdW-1:0];
      usable_q <= usable_d;
      irq_valid_q <= irq_valid_d;
      irq_id_q <= irq_id_d;
      irq_count_q <= irq_count_d;
      close_q <= close_d;
      take_q <= deliver;
      fatal_q <= fatal_d;
      bnd_prev_q <= bnd;
      bnd_lo_inc_q <= (CountW / 2 + 1)'(bnd[CountW/2-1:0]) + 1'b1;
      bnd_hi_inc_q <= bnd[CountW-1:CountW/2] + 1'b1;
      // a rollback clears the view's front flag but keeps the boundary, so the flag is kept
      // here until the boundary moves; the flag can show only in the cycle that lowers the
      // boundary when a halt follows at once, so it is taken ahead of that move
      if (view_i.front) begin
        bnd_front_q <= 1'b1;
      end else if (view_i.commit || (bnd != bnd_prev_q) || fenced_i) begin
        bnd_front_q <= 1'b0;
      end
    end
  end

  // outputs; the replayed entry leaves with the restart pulse itself, because the cores may
  // retire in the restart cycle
  logic irq_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_out_q <= 1'b0;
    end else begin
      irq_out_q <= irq_valid_d || (owed_d && usable_d && restart_next_i);
    end
  end

  assign irq_valid_o = irq_out_q;
  assign irq_id_o = irq_id_q;
  assign irq_count_o = irq_count_q;
  assign irq_close_o = close_q;
  assign fatal_o = fatal_q;

  // a close in front at the count of an interrupt the checker has not reached waits
  assign front_hold_o = usable && !owed_q && view_i.running && !view_i.restart && !chk_seen_q
      && (retired_main_i == ent_count) && (retired_chk_i != ent_count);

  // the id word has no data above the id; the commit epoch is not needed with count keys, and
  // a core at the boundary is a stronger condition than a close
  logic unused;
  assign unused = ^{id_data[EccDataW-1:IrqIdW], id_enc[EccDataW-1:0], id_fix[EccDataW-1:0],
                    view_i.commit_epoch, view_i.closed};

  `EB_ASSERT(BoundaryPlusOne, bnd_inc == bnd_prev_q + 1'b1)
  `EB_ASSERT(UsableMatchesDecode, usable_q == (ent_valid_q && !err_double_o))
  `EB_ASSERT(
      RepairFromRegisters,
      serve_i && !err_double_o |-> ent_count_q == count_data && ent_id_q == id_data[IrqIdW-1:0])
  `EB_ASSERT(IrqValidRetimed, irq_out_q == (irq_valid_q || (owed_q && usable && view_i.restart)))
  `EB_ASSERT(DeliverOnce, irq_valid_q |-> !(owed_q && view_i.restart))
  `EB_ASSERT(AtOrAboveCounts,
             irq_valid_q |-> (irq_count_o >= retired_main_i) && (irq_count_o >= retired_chk_i))
  `EB_ASSERT(ReplayAtOrAboveRestore,
             (irq_valid_o && !irq_valid_q) |-> irq_count_o >= view_i.commit_count)
  `EB_ASSERT(DeliverRunning, irq_valid_q |-> $past(view_i.running))
  `EB_ASSERT(OneEntry, deliver |-> !ent_valid_q)
  `EB_ASSERT(ReplayAtRestart, (irq_valid_o && !irq_valid_q) |-> view_i.restart)
  `EB_ASSERT(FatalPulse, fatal_o |=> !fatal_o)
  `EB_ASSERT(NoCloseFenced, fenced_i |=> !irq_close_o)
  `EB_ASSERT(OutputsKnown, !$isunknown({irq_valid_o, irq_close_o, front_hold_o, fatal_o}))

endmodule
