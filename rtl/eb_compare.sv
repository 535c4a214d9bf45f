`include "eb_assert.svh"

// verilator lint_off SYNCASYNCNET
// readies are gated with rst_ni so that no port accepts while reset is asserted
module eb_compare
  import eb_pkg::*;
#(
    parameter pair_t Pair = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // main requests, a read record reserves len+1 replication beats
    input  logic    main_wr_valid_i,
    input  cmp_wr_t main_wr_i,
    output logic    main_wr_ready_o,
    // room for a plain beat in this cycle, and in the next cycle whatever this one pushes
    output logic    main_wr_room_o,
    output logic    main_wr_room_next_o,
    output logic    atom_room_next_o,
    input  logic    main_rd_valid_i,
    input  cmp_rd_t main_rd_i,
    output logic    main_rd_ready_o,

    // the main core's presented request waits for the block
    input logic main_blocked_i,

    // main responses to replicate
    input logic    repl_r_valid_i,
    input repl_r_t repl_r_i,
    input logic    repl_b_valid_i,
    input repl_b_t repl_b_i,

    // checker requests
    input  logic    chk_wr_valid_i,
    input  cmp_wr_t chk_wr_i,
    output logic    chk_wr_ready_o,
    // the checker's write waits at its port or in its capture queue for a beat to be taken
    input  logic    chk_wr_wait_i,
    // skew fifo entries of the checker's epoch that the checker has not taken
    output logic    [SkewCntW-1:0] skew_count_o,
    // all skew fifo entries that the checker has not taken
    output logic    [SkewCntW-1:0] skew_total_o,
    input  logic    chk_rd_valid_i,
    input  cmp_rd_t chk_rd_i,
    output logic    chk_rd_ready_o,

    // checker responses
    output logic    chk_r_valid_o,
    output core_r_t chk_r_o,
    input  logic    chk_r_ready_i,
    output logic    chk_b_valid_o,
    output core_b_t chk_b_o,
    input  logic    chk_b_ready_i,

    // control port taps
    input ctrl_in_t ctrl_main_i,
    input ctrl_in_t ctrl_chk_i,
    input logic     ckpt_ready_main_i,
    input logic     ckpt_ready_chk_i,
    input epoch_t   epoch_main_i,
    input epoch_t   epoch_chk_i,

    // configuration and control
    input  logic     [TimeoutW-1:0] stall_timeout_i,
    input  logic                    halt_i,
    input  logic                    discard_i,
    input  inj_cfg_t                inj_i,
    output logic                    inj_done_o,

    // results
    output cmp_status_t status_o,
    output err_evt_t    mismatch_o,
    output err_evt_t    ecc_o
);

  localparam int unsigned RecDepth = ReplDepth;
  localparam int unsigned BDepth = SkewDepth;
  localparam int unsigned WrW = $bits(cmp_wr_t);
  localparam int unsigned RdW = $bits(cmp_rd_t);
  localparam int unsigned ReplRW = $bits(repl_r_t);
  localparam int unsigned ReplBW = $bits(repl_b_t);
  localparam int unsigned RecCntW = $clog2(RecDepth + 1);
  localparam int unsigned BCntW = $clog2(BDepth + 1);
  localparam int unsigned ResvW = ReplCntW + 1;

  logic     failed_q;
  logic     stop;
  logic     flush;

  // verilator lint_off UNUSEDSIGNAL
  // the injection core bit, the record epoch and the ecc payload beyond the address are not
  // needed here
  inj_cfg_t inj_unused;
  logic     rec_inj_done;
  // verilator lint_on UNUSEDSIGNAL

  assign inj_unused = inj_i;

  assign flush = discard_i;

  // injection arming
  logic inj_used_q;
  logic inj_skew;
  logic inj_repl;
  logic inj_done_skew;
  logic inj_done_repl;
  logic force_now;

  assign inj_skew = inj_i.arm && (inj_i.target == InjSkew) && (inj_i.pair == Pair) && !inj_used_q;
  assign inj_repl = inj_i.arm && (inj_i.target == InjRepl) && (inj_i.pair == Pair) && !inj_used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_used_q <= 1'b0;
    end else if (!inj_i.arm) begin
      inj_used_q <= 1'b0;
    end else if (inj_done_skew || inj_done_repl) begin
      inj_used_q <= 1'b1;
    end
  end

  // an armed injection waits one cycle after it lands for the arm to drop
  logic inj_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_wait_q <= 1'b0;
    end else begin
      inj_wait_q <= (main_wr_valid_i && main_wr_ready_o && inj_skew) ||
                    (repl_r_valid_i && !halt_i && inj_repl);
    end
  end

  assign inj_done_o = inj_done_skew || inj_done_repl || force_now;

  // skew fifo of main write beats
  logic                   main_wr_push;
  logic    [SkewCntW-1:0] skew_unmatched;
  logic    [SkewCntW-1:0] skew_cnt;
  logic                   skew_head_valid;
  cmp_wr_t                skew_head;
  logic                   skew_ecc_valid;
  logic                   skew_ecc_double;
  logic    [ EccSynW-1:0] skew_ecc_syn;
  // verilator lint_off UNUSEDSIGNAL
  // only the address of a failing entry is reported
  cmp_wr_t                skew_ecc_data;
  // verilator lint_on UNUSEDSIGNAL
  logic                   wr_accept;
  logic                   wr_match;
  logic                   skew_pend_valid;
  epoch_t                 skew_pend_epoch;

  logic    [   BCntW-1:0] b_owed_q;
  logic    [   ResvW-1:0] resv_q;

  assign main_wr_ready_o = rst_ni && (skew_unmatched < SkewCntW'(SkewDepth)) &&
                           (b_owed_q < BCntW'(BDepth)) &&
                           (!main_wr_i.attr.atop[AtopW-1] || (resv_q < ResvW'(ReplDepth)));
  assign main_wr_push = main_wr_valid_i && main_wr_ready_o;

  // next-cycle room for the capture unit's ready registers, which cannot see whether this cycle
  // pushes, so the room for two beats is given beside the room for one
  assign main_wr_room_o = (skew_unmatched < SkewCntW'(SkewDepth)) && (b_owed_q < BCntW'(BDepth));
  assign main_wr_room_next_o = (skew_unmatched < SkewCntW'(SkewDepth - 1)) &&
                               (b_owed_q < BCntW'(BDepth - 1));
  assign atom_room_next_o = (resv_q + ResvW'(BeatsPerLine + 2) <= ResvW'(ReplDepth));

  `EB_ASSERT(RoomNextHolds_A, main_wr_room_next_o && !flush |=> main_wr_room_o)
  `EB_ASSERT(RoomHoldsIdle_A, main_wr_room_o && !main_wr_valid_i |=> main_wr_room_o)

  eb_compare_fifo #(
      .Width(WrW),
      .Depth(SkewDepth)
  ) u_skew (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .push_valid_i  (main_wr_push),
      .push_data_i   (main_wr_i),
      .count_o       (skew_cnt),
      .inj_valid_i   (inj_skew && !inj_wait_q),
      .inj_double_i  (inj_i.double_bit),
      .inj_bit_i     (inj_i.bit_pos),
      .inj_done_o    (inj_done_skew),
      .pop_valid_o   (skew_head_valid),
      .pop_data_o    (skew_head),
      .pop_ready_i   (wr_accept),
      .ecc_valid_o   (skew_ecc_valid),
      .ecc_double_o  (skew_ecc_double),
      .ecc_syndrome_o(skew_ecc_syn),
      .ecc_data_o    (skew_ecc_data)
  );

  eb_compare_pend #(
      .Depth(SkewDepth)
  ) u_skew_pend (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .push_i      (main_wr_push),
      .push_epoch_i(main_wr_i.epoch),
      .match_i     (wr_match),
      .count_o     (skew_unmatched),
      .pend_valid_o(skew_pend_valid),
      .pend_epoch_o(skew_pend_epoch)
  );

  // write compare, stage 1 holds both beats
  logic    wr1_valid_q;
  cmp_wr_t wr1_main_q;
  cmp_wr_t wr1_chk_q;

  assign chk_wr_ready_o = rst_ni && skew_head_valid && !stop;
  assign wr_accept = chk_wr_valid_i && chk_wr_ready_o;

  // skew fifo entries by epoch parity
  // The fifo holds main beats of the two oldest open epochs at most, so the parity of the
  // checker's epoch selects its own entries. An entry with an uncorrectable word stops compare
  // in the cycle it reaches the head, so a popped epoch bit is always the pushed one.
  logic [1:0][SkewCntW-1:0] skew_epoch_cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skew_epoch_cnt_q <= '0;
    end else if (flush) begin
      skew_epoch_cnt_q <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        skew_epoch_cnt_q[p] <= skew_epoch_cnt_q[p] +
                               SkewCntW'(main_wr_push && (main_wr_i.epoch[0] == p[0])) -
                               SkewCntW'(wr_accept && (skew_head.epoch[0] == p[0]));
      end
    end
  end

  assign skew_count_o = skew_epoch_cnt_q[epoch_chk_i[0]];
  assign skew_total_o = skew_cnt;

  `EB_ASSERT(SkewEpochSum_A, 32'(skew_epoch_cnt_q[0]) + 32'(skew_epoch_cnt_q[1]) == 32'(skew_cnt))

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr1_valid_q <= 1'b0;
    end else begin
      wr1_valid_q <= wr_accept && !flush;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_accept) begin
      wr1_main_q <= skew_head;
      wr1_chk_q  <= chk_wr_i;
    end
  end

  // write compare, stage 2 holds the field results
  logic  wr2_valid_q;
  logic  wr2_addr_eq_q;
  logic  wr2_data_eq_q;
  logic  wr2_strb_eq_q;
  logic  wr2_attr_eq_q;
  logic  wr2_epoch_eq_q;
  logic  wr2_last_q;
  addr_t wr2_addr_q;
  logic  wr2_equal;
  logic  wr_burst_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr2_valid_q <= 1'b0;
    end else begin
      wr2_valid_q <= wr1_valid_q && !flush;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr1_valid_q) begin
      wr2_addr_eq_q  <= (wr1_main_q.addr == wr1_chk_q.addr);
      wr2_data_eq_q  <= (wr1_main_q.data == wr1_chk_q.data);
      wr2_strb_eq_q  <= (wr1_main_q.strb == wr1_chk_q.strb);
      wr2_attr_eq_q  <= (wr1_main_q.attr == wr1_chk_q.attr) && (wr1_main_q.last == wr1_chk_q.last);
      wr2_epoch_eq_q <= (wr1_main_q.epoch == wr1_chk_q.epoch);
      wr2_last_q     <= wr1_main_q.last;
      wr2_addr_q     <= wr1_main_q.addr;
    end
  end

  assign wr2_equal = wr2_addr_eq_q && wr2_data_eq_q && wr2_strb_eq_q && wr2_attr_eq_q &&
                     wr2_epoch_eq_q;
  assign wr_match = wr2_valid_q && wr2_equal && !stop && !flush;
  assign wr_burst_done = wr_match && wr2_last_q;

  // read records
  logic                  main_rd_push;
  logic    [RecCntW-1:0] rec_unmatched;
  logic    [RecCntW-1:0] rec_cnt;
  logic                  rec_head_valid;
  cmp_rd_t               rec_head;
  logic                  rec_ecc_valid;
  logic                  rec_ecc_double;
  logic    [EccSynW-1:0] rec_ecc_syn;
  // verilator lint_off UNUSEDSIGNAL
  cmp_rd_t               rec_ecc_data;
  // verilator lint_on UNUSEDSIGNAL
  logic                  rd_accept;
  logic                  rd_match;
  logic                  rec_pend_valid;
  epoch_t                rec_pend_epoch;
  logic    [  ResvW-1:0] resv_need;
  logic                  r_pop;

  assign resv_need = ResvW'(main_rd_i.attr.len) + ResvW'(1);

  // an atomic that returns a value reserves its one r beat with its write; a read record leaves
  // room for it while such a beat is presented, which is judged from the data alone to keep the
  // read ready free of the write valid
  logic atom_want;
  logic atom_push;

  assign atom_want = main_wr_i.last && main_wr_i.attr.atop[AtopW-1];
  assign atom_push = main_wr_push && atom_want;
  assign main_rd_ready_o = rst_ni && (rec_unmatched < RecCntW'(RecDepth)) &&
                           (resv_q + resv_need + ResvW'(atom_want) <= ResvW'(ReplDepth));
  assign main_rd_push = main_rd_valid_i && main_rd_ready_o;

  eb_compare_fifo #(
      .Width(RdW),
      .Depth(RecDepth)
  ) u_rec (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .push_valid_i  (main_rd_push),
      .push_data_i   (main_rd_i),
      .count_o       (rec_cnt),
      .inj_valid_i   (1'b0),
      .inj_double_i  (1'b0),
      .inj_bit_i     ('0),
      .inj_done_o    (rec_inj_done),
      .pop_valid_o   (rec_head_valid),
      .pop_data_o    (rec_head),
      .pop_ready_i   (rd_accept),
      .ecc_valid_o   (rec_ecc_valid),
      .ecc_double_o  (rec_ecc_double),
      .ecc_syndrome_o(rec_ecc_syn),
      .ecc_data_o    (rec_ecc_data)
  );

  eb_compare_pend #(
      .Depth(RecDepth)
  ) u_rec_pend (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .push_i      (main_rd_push),
      .push_epoch_i(main_rd_i.epoch),
      .match_i     (rd_match),
      .count_o     (rec_unmatched),
      .pend_valid_o(rec_pend_valid),
      .pend_epoch_o(rec_pend_epoch)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_q <= '0;
    end else if (flush) begin
      resv_q <= '0;
    end else begin
      resv_q <= resv_q + (main_rd_push ? resv_need : '0) + ResvW'(atom_push) - ResvW'(r_pop);
    end
  end

  // read compare, epoch is not compared
  logic    rd1_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // the epoch of a read is not compared
  cmp_rd_t rd1_main_q;
  cmp_rd_t rd1_chk_q;
  // verilator lint_on UNUSEDSIGNAL
  logic    rd2_valid_q;
  logic    rd2_equal_q;
  addr_t   rd2_addr_q;

  assign chk_rd_ready_o = rst_ni && rec_head_valid && !stop;
  assign rd_accept = chk_rd_valid_i && chk_rd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd1_valid_q <= 1'b0;
      rd2_valid_q <= 1'b0;
    end else begin
      rd1_valid_q <= rd_accept && !flush;
      rd2_valid_q <= rd1_valid_q && !flush;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_accept) begin
      rd1_main_q <= rec_head;
      rd1_chk_q  <= chk_rd_i;
    end
    if (rd1_valid_q) begin
      rd2_equal_q <= (rd1_main_q.id == rd1_chk_q.id) && (rd1_main_q.addr == rd1_chk_q.addr) &&
                     (rd1_main_q.attr == rd1_chk_q.attr);
      rd2_addr_q <= rd1_main_q.addr;
    end
  end

  assign rd_match = rd2_valid_q && rd2_equal_q && !stop && !flush;

  // ordinals of compared requests, in step with the captures
  seq_t wr_done_q;
  seq_t rd_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_done_q <= '0;
      rd_done_q <= '0;
    end else if (flush) begin
      wr_done_q <= '0;
      rd_done_q <= '0;
    end else begin
      if (wr_burst_done) begin
        wr_done_q <= wr_done_q + 1'b1;
      end
      if (rd_match) begin
        rd_done_q <= rd_done_q + 1'b1;
      end
    end
  end

  // replicated r beats
  logic                   r_head_valid;
  repl_r_t                r_head;
  logic    [ReplCntW-1:0] r_cnt;
  logic                   r_ecc_valid;
  logic                   r_ecc_double;
  logic    [ EccSynW-1:0] r_ecc_syn;
  // verilator lint_off UNUSEDSIGNAL
  repl_r_t                r_ecc_data;
  // verilator lint_on UNUSEDSIGNAL
  logic                   r_released;
  seq_t                   r_dist;

  eb_compare_fifo #(
      .Width(ReplRW),
      .Depth(ReplDepth)
  ) u_repl_r (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .push_valid_i  (repl_r_valid_i && !halt_i),
      .push_data_i   (repl_r_i),
      .count_o       (r_cnt),
      .inj_valid_i   (inj_repl && !inj_wait_q),
      .inj_double_i  (inj_i.double_bit),
      .inj_bit_i     (inj_i.bit_pos),
      .inj_done_o    (inj_done_repl),
      .pop_valid_o   (r_head_valid),
      .pop_data_o    (r_head),
      .pop_ready_i   (r_pop),
      .ecc_valid_o   (r_ecc_valid),
      .ecc_double_o  (r_ecc_double),
      .ecc_syndrome_o(r_ecc_syn),
      .ecc_data_o    (r_ecc_data)
  );

  // released once the checker's read of that ordinal compared equal, or its write for the r
  // beat of an atomic
  assign r_dist = (r_head.by_write ? wr_done_q : rd_done_q) - r_head.seq - 1'b1;
  assign r_released = !r_dist[SeqW-1];
  assign chk_r_valid_o = r_head_valid && r_released && !stop;
  assign chk_r_o = r_head.r;
  assign r_pop = chk_r_valid_o && chk_r_ready_i;

  // replicated b responses
  // verilator lint_off UNUSEDSIGNAL
  // read by assertions only
  logic                b_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic                b_head_valid;
  repl_b_t             b_head;
  logic    [BCntW-1:0] b_cnt;
  logic                b_released;
  seq_t                b_dist;
  logic                b_pop;

  eb_fifo #(
      .Width(ReplBW),
      .Depth(BDepth)
  ) u_repl_b (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .push_valid_i(repl_b_valid_i && !halt_i && !flush),
      .push_data_i (repl_b_i),
      .push_ready_o(b_push_ready),
      .pop_valid_o (b_head_valid),
      .pop_data_o  (b_head),
      .pop_ready_i (b_pop),
      .count_o     (b_cnt)
  );

  assign b_dist = wr_done_q - b_head.seq - 1'b1;
  assign b_released = !b_dist[SeqW-1];
  assign chk_b_valid_o = b_head_valid && b_released && !stop;
  assign chk_b_o = b_head.b;
  assign b_pop = chk_b_valid_o && chk_b_ready_i && !flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_owed_q <= '0;
    end else if (flush) begin
      b_owed_q <= '0;
    end else begin
      b_owed_q <= b_owed_q + BCntW'(main_wr_push && main_wr_i.last) - BCntW'(b_pop);
    end
  end

  // checkpoint signatures and marker counts
  logic   sig_pair;
  logic   sig_uneven;
  logic   sig_main_ahead;
  logic   sig_word_paired;
  logic   sig_done;
  logic   sig_valid;
  epoch_t sig_epoch;
  logic   sig_count_eq;
  logic   sig_crc_eq;

  eb_compare_ckpt u_ckpt (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush),
      .ctrl_main_i      (ctrl_main_i),
      .ctrl_chk_i       (ctrl_chk_i),
      .ckpt_ready_main_i(ckpt_ready_main_i),
      .ckpt_ready_chk_i (ckpt_ready_chk_i),
      .epoch_main_i     (epoch_main_i),
      .epoch_chk_i      (epoch_chk_i),
      .pair_o           (sig_pair),
      .uneven_o         (sig_uneven),
      .main_ahead_o     (sig_main_ahead),
      .word_paired_o    (sig_word_paired),
      .done_o           (sig_done),
      .valid_o          (sig_valid),
      .epoch_o          (sig_epoch),
      .count_eq_o       (sig_count_eq),
      .crc_eq_o         (sig_crc_eq)
  );

  // oldest unmatched main record
  logic skew_older;

  always_comb begin
    epoch_t age_gap;
    age_gap = rec_pend_epoch - skew_pend_epoch;
    skew_older = (age_gap != '0) && !age_gap[EpochW-1];
  end

  always_comb begin
    status_o = '0;
    status_o.sig_valid = sig_valid;
    status_o.sig_epoch = sig_epoch;
    status_o.sig_equal = sig_count_eq && sig_crc_eq;
    status_o.pend_valid = skew_pend_valid || rec_pend_valid;
    if (skew_pend_valid && (!rec_pend_valid || skew_older)) begin
      status_o.pend_epoch = skew_pend_epoch;
    end else begin
      status_o.pend_epoch = rec_pend_epoch;
    end
  end

  // stall timeout
  // excused and halted cycles hold the count, and only progress restarts it
  logic [TimeoutW-1:0] stall_cnt_q;
  logic                waiting;
  logic                main_waiting;
  logic                excused;
  logic                progress;
  logic                stall;
  logic                stall_last;
  logic                timeout_q;

  assign waiting = (skew_cnt != '0) || (rec_cnt != '0) || chk_wr_valid_i || chk_wr_wait_i ||
                   chk_rd_valid_i || (r_cnt != '0) || (b_cnt != '0) || sig_uneven;
  assign main_waiting = (skew_cnt != '0) || (rec_cnt != '0) || (r_cnt != '0) || (b_cnt != '0) ||
                        sig_main_ahead;

  // a blocked main core excuses only a checker request that waits for it. Anything of the main
  // core that waits for the checker still counts, because the block can be waiting on the
  // checker too (a line that frees only when the checker ends its epoch). So does a checker
  // ahead in the checkpoint stream: the main core's stream waits for no request, and a checker
  // that has ended an epoch its main core has not keeps that epoch from closing in front of the
  // main core's waiting request.
  assign excused = main_blocked_i && !main_waiting && !sig_uneven;
  assign progress = wr_accept || rd_accept || r_pop || b_pop || sig_pair || sig_word_paired;
  assign stall = waiting && !progress && !halt_i && !failed_q && !excused;
  assign stall_last = (stall_cnt_q + 1'b1 == stall_timeout_i) && (stall_timeout_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_cnt_q <= '0;
      timeout_q   <= 1'b0;
    end else if (flush) begin
      stall_cnt_q <= '0;
      timeout_q   <= 1'b0;
    end else begin
      if (progress) begin
        stall_cnt_q <= '0;
      end else if (stall && (stall_cnt_q != stall_timeout_i)) begin
        stall_cnt_q <= stall_cnt_q + 1'b1;
      end
      timeout_q <= stall && stall_last;
    end
  end

  // forced mismatch, once per arming
  logic force_armed;
  logic force_sent_q;
  logic force_q;

  assign force_armed = inj_i.arm && (inj_i.target == InjMismatch);
  assign force_now   = force_armed && (inj_i.pair == Pair) && !force_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      force_sent_q <= 1'b0;
      force_q      <= 1'b0;
    end else begin
      force_sent_q <= force_armed;
      force_q      <= force_now && !flush;
    end
  end

  // fifo words of this cycle, uncorrectable and corrected
  logic [2:0] fifo_double;
  logic [2:0] fifo_single;
  logic [1:0] fifo_double_count;
  logic [1:0] fifo_single_count;
  logic       detect_several;
  logic       detect_other;

  assign fifo_double = {r_ecc_valid && r_ecc_double, rec_ecc_valid && rec_ecc_double,
                        skew_ecc_valid && skew_ecc_double};
  assign fifo_single = {r_ecc_valid && !r_ecc_double, rec_ecc_valid && !rec_ecc_double,
                        skew_ecc_valid && !skew_ecc_double};
  assign fifo_double_count = 2'(fifo_double[0]) + 2'(fifo_double[1]) + 2'(fifo_double[2]);
  assign fifo_single_count = 2'(fifo_single[0]) + 2'(fifo_single[1]) + 2'(fifo_single[2]);

  // more than one detection in this cycle, with and without the uncorrectable fifo words
  always_comb begin
    logic [3:0] count;
    count = 4'(force_q) + 4'(sig_done && !sig_count_eq)
        + 4'(sig_done && sig_count_eq && !sig_crc_eq) + 4'(wr2_valid_q && !wr2_equal)
        + 4'(rd2_valid_q && !rd2_equal_q) + 4'(timeout_q);
    detect_other = count > 4'd1;
    detect_several = count + 4'(fifo_double_count) > 4'd1;
  end

  // mismatch report, the first one freezes the pair until discard
  // an uncorrectable fifo word also carries the corrected words of its cycle
  err_evt_t mismatch;

  always_comb begin
    mismatch = '0;
    mismatch.pair = Pair;
    mismatch.valid = 1'b1;
    if (force_q) begin
      mismatch.kind = ErrForced;
    end else if (sig_done && !sig_count_eq) begin
      mismatch.kind = ErrMmMarker;
    end else if (sig_done && !sig_crc_eq) begin
      mismatch.kind = ErrMmSig;
    end else if (fifo_double[0]) begin
      mismatch.kind     = ErrFifoEcc;
      mismatch.addr     = skew_ecc_data.addr;
      mismatch.syndrome = skew_ecc_syn;
    end else if (fifo_double[1]) begin
      mismatch.kind     = ErrFifoEcc;
      mismatch.addr     = rec_ecc_data.addr;
      mismatch.syndrome = rec_ecc_syn;
    end else if (fifo_double[2]) begin
      mismatch.kind     = ErrFifoEcc;
      mismatch.syndrome = r_ecc_syn;
    end else if (wr2_valid_q && !wr2_equal) begin
      mismatch.addr = wr2_addr_q;
      if (!wr2_addr_eq_q) begin
        mismatch.kind = ErrMmAddr;
      end else if (!wr2_data_eq_q) begin
        mismatch.kind = ErrMmData;
      end else if (!wr2_strb_eq_q) begin
        mismatch.kind = ErrMmStrb;
      end else if (!wr2_attr_eq_q) begin
        mismatch.kind = ErrMmAttr;
      end else begin
        mismatch.kind = ErrMmEpoch;
      end
    end else if (rd2_valid_q && !rd2_equal_q) begin
      mismatch.kind = ErrMmRead;
      mismatch.addr = rd2_addr_q;
    end else if (timeout_q) begin
      mismatch.kind = ErrTimeout;
      mismatch.addr = skew_head_valid ? skew_head.addr : '0;
    end else begin
      mismatch.valid = 1'b0;
    end
    if (mismatch.kind == ErrFifoEcc) begin
      mismatch.multi = detect_several || (fifo_single != '0);
      mismatch.corr_extra = ErrCntW'(fifo_single_count);
    end else begin
      mismatch.multi = detect_other;
    end
    if (failed_q || flush) begin
      mismatch.valid = 1'b0;
    end
  end

  assign mismatch_o = mismatch;

  // nothing more is matched or answered once a mismatch is seen
  assign stop = failed_q || mismatch.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q <= 1'b0;
    end else if (flush) begin
      failed_q <= 1'b0;
    end else if (mismatch.valid) begin
      failed_q <= 1'b1;
    end
  end

  // fifo words that the mismatch report does not carry; an uncorrectable one behind a forced or
  // signature mismatch comes here, so that it is recorded as a fifo error
  logic ecc_double;

  assign ecc_double = (fifo_double != '0) && mismatch.valid && (mismatch.kind != ErrFifoEcc);

  always_comb begin
    ecc_o = '0;
    ecc_o.pair = Pair;
    ecc_o.kind = ErrFifoEcc;
    ecc_o.corrected = 1'b1;
    ecc_o.multi = fifo_single_count > 2'd1;
    ecc_o.corr_extra = ErrCntW'(fifo_single_count - 2'd1);
    if (ecc_double) begin
      ecc_o.valid = 1'b1;
      ecc_o.corrected = 1'b0;
      ecc_o.multi = 3'(fifo_double_count) + 3'(fifo_single_count) > 3'd1;
      ecc_o.corr_extra = ErrCntW'(fifo_single_count);
      if (fifo_double[0]) begin
        ecc_o.addr     = skew_ecc_data.addr;
        ecc_o.syndrome = skew_ecc_syn;
      end else if (fifo_double[1]) begin
        ecc_o.addr     = rec_ecc_data.addr;
        ecc_o.syndrome = rec_ecc_syn;
      end else begin
        ecc_o.syndrome = r_ecc_syn;
      end
    end else if (fifo_single[0]) begin
      ecc_o.valid    = 1'b1;
      ecc_o.addr     = skew_ecc_data.addr;
      ecc_o.syndrome = skew_ecc_syn;
    end else if (fifo_single[1]) begin
      ecc_o.valid    = 1'b1;
      ecc_o.addr     = rec_ecc_data.addr;
      ecc_o.syndrome = rec_ecc_syn;
    end else if (fifo_single[2]) begin
      ecc_o.valid    = 1'b1;
      ecc_o.syndrome = r_ecc_syn;
    end
    if (!ecc_o.valid || (mismatch.valid && (mismatch.kind == ErrFifoEcc))) begin
      ecc_o.valid = 1'b0;
      ecc_o.multi = 1'b0;
      ecc_o.corr_extra = '0;
    end
  end

  // handshakes and invariants
  `EB_ASSERT(a_chk_r_hold,
             chk_r_valid_o && !chk_r_ready_i && !flush |=> stop || (chk_r_valid_o && $stable
             (chk_r_o)))
  `EB_ASSERT(a_chk_b_hold,
             chk_b_valid_o && !chk_b_ready_i && !flush |=> stop || (chk_b_valid_o && $stable
             (chk_b_o)))
  `EB_ASSERT(a_b_room, repl_b_valid_i && !halt_i && !flush |-> b_push_ready)
  `EB_ASSERT(a_b_owed, b_cnt <= b_owed_q)
  `EB_ASSERT(a_r_resv, ResvW'(r_cnt) <= resv_q)
  `EB_ASSERT(a_resv_bound, resv_q <= ResvW'(ReplDepth))
  `EB_ASSERT(a_skew_bound, skew_cnt <= skew_unmatched)
  `EB_ASSERT(a_rec_bound, rec_cnt <= rec_unmatched)
  `EB_ASSERT(a_repl_r_owed, repl_r_valid_i && !halt_i && !flush |-> r_cnt < ReplCntW'(ReplDepth))
  `EB_ASSERT(a_blocked_hold, excused && !progress && !flush |=> $stable(stall_cnt_q))
  `EB_ASSERT(a_main_wait_stalls, main_waiting && !progress && !halt_i && !failed_q |-> stall)
  `EB_ASSERT(a_stream_wait_stalls, sig_uneven && !progress && !halt_i && !failed_q |-> stall)
  `EB_ASSERT_KNOWN(a_mismatch_known, mismatch_o.valid)

endmodule
