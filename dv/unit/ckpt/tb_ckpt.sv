module tb_ckpt;
  import eb_pkg::*;

  localparam int Rounds = 40;
  localparam int Watchdog = 400000;
  localparam int FlipNone = 0;
  localparam int FlipSingle = 1;
  localparam int FlipDouble = 2;
  localparam int FirstOut = 2;

  logic                      clk;
  logic                      rst_n;
  // the ready registers leave reset a cycle ahead, as behind the block's reset synchronizer
  logic                      early_rst_n;
  logic       [NumCores-1:0] ckpt_valid;
  ckpt_word_t [NumCores-1:0] ckpt_data;
  logic       [NumCores-1:0] ckpt_ready;
  logic       [NumCores-1:0] free;
  logic       [NumPairs-1:0] done;
  logic       [NumPairs-1:0] commit;
  logic       [NumPairs-1:0] discard;
  logic       [NumPairs-1:0] restore_start;
  logic       [NumPairs-1:0] restore_next;
  logic       [NumCores-1:0] restore_valid;
  ckpt_word_t [NumCores-1:0] restore_data;
  logic       [NumPairs-1:0] restore_done;
  logic       [NumPairs-1:0] restore_err;
  inj_cfg_t                  inj;
  logic                      inj_done;
  err_evt_t   [NumPairs-1:0] ecc;

  // the port registers of the block sit in front of the store
  ctrl_in_t   [NumCores-1:0] port_in;
  ctrl_in_t   [NumCores-1:0] port_reg;
  logic       [NumCores-1:0] port_held;
  logic       [NumCores-1:0] reg_valid;
  ckpt_word_t [NumCores-1:0] reg_data;

  for (genvar c = 0; c < NumCores; c++) begin : g_port
    always_comb begin
      port_in[c] = '0;
      port_in[c].ckpt_valid = ckpt_valid[c];
      port_in[c].ckpt_data = ckpt_data[c];
    end

    eb_ctrl_in u_ctrl_in (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .ctrl_i      (port_in[c]),
        .ckpt_ready_i(ckpt_ready[c]),
        .discard_i   (discard[c/2]),
        .ctrl_o      (port_reg[c]),
        .ckpt_held_o (port_held[c])
    );

    assign reg_valid[c] = port_reg[c].ckpt_valid;
    assign reg_data[c]  = port_reg[c].ckpt_data;
  end

  eb_ckpt dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .early_rst_ni   (early_rst_n),
      .ckpt_valid_i   (reg_valid),
      .ckpt_held_i    (port_held),
      .ckpt_data_i    (reg_data),
      .ckpt_ready_o   (ckpt_ready),
      .free_o         (free),
      .done_o         (done),
      .commit_i       (commit),
      .discard_i      (discard),
      .restore_start_i(restore_start),
      .restore_next_i (restore_next),
      .restore_valid_o(restore_valid),
      .restore_data_o (restore_data),
      .restore_done_o (restore_done),
      .restore_err_o  (restore_err),
      .inj_i          (inj),
      .inj_done_o     (inj_done),
      .ecc_o          (ecc)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned        seed;
  int                 errors;
  logic        [63:0] rng;

  // one random stream for every thread, so a seed selects the whole run
  function automatic int unsigned rnd();
    rng = rng * 64'd6364136223846793005 + 64'd1442695040888963407;
    return rng[63:32];
  endfunction

  longint     cycle;

  // core stream drivers
  int         drv_todo      [NumCores];
  int         drv_idx       [NumCores];
  bit         drv_halt      [NumCores];
  int         drv_linger    [NumCores];
  int         drv_gap       [NumCores];
  int         drv_serial    [NumCores];

  // model of the two buffers of every core
  int         m_pend_cnt    [NumCores];
  // words taken at the port in the last cycle, the discard seen then, and the last ready
  bit         m_reg_xfer    [NumCores];
  bit         m_reg_stale   [NumCores];
  ckpt_word_t m_reg_data    [NumCores];
  bit         m_ready_prev  [NumCores];
  ckpt_word_t m_pend_data   [NumCores] [CkptWords];
  int         m_pend_flip   [NumCores] [CkptWords];
  bit         m_com_valid   [NumCores];
  ckpt_word_t m_com_data    [NumCores] [CkptWords];
  int         m_com_flip    [NumCores] [CkptWords];
  bit         m_drop        [NumCores];

  // injection expected by the model
  bit         m_inj_wait    [NumCores];
  int         m_inj_kind    [NumCores];
  longint     m_inj_done_at;
  int         inj_seen;
  int         inj_expected;

  // restore tracking per pair
  bit         m_rs_active   [NumPairs];
  longint     m_rs_start    [NumPairs];
  int         m_rs_stop     [NumPairs];
  int         rs_count      [NumPairs];
  int         rs_corrected;
  int         rs_multi;
  int         rs_mixed;
  int         rs_two_pairs;
  int         rs_uncorr;
  int         commits;
  int         stalls_seen;

  function automatic bit pair_busy_restore(int p);
    return m_rs_active[p];
  endfunction

  // stream drivers, inputs change at the falling edge
  always @(negedge clk) begin
    if (!rst_n) begin
      ckpt_valid <= '0;
      for (int c = 0; c < NumCores; c++) begin
        drv_idx[c]  = 0;
        drv_todo[c] = 0;
      end
    end else begin
      for (int c = 0; c < NumCores; c++) begin
        if (drv_halt[c]) begin
          if (drv_linger[c] > 0) begin
            drv_linger[c]--;
          end else begin
            ckpt_valid[c] <= 1'b0;
            drv_idx[c]  = 0;
            drv_todo[c] = 0;
          end
        end else if (!ckpt_valid[c] && drv_todo[c] > 0) begin
          if ((rnd() % 100) >= drv_gap[c]) begin
            ckpt_valid[c] <= 1'b1;
            ckpt_data[c]  <= {8'(c), 8'(drv_serial[c]), 8'(drv_idx[c]), 8'(rnd()), rnd()};
          end
        end
      end
    end
  end

  // driver handshake bookkeeping at the rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NumCores; c++) begin
        if (ckpt_valid[c] && ckpt_ready[c] && !drv_halt[c]) begin
          drv_idx[c]++;
          if (drv_idx[c] == CkptWords) begin
            drv_idx[c] = 0;
            drv_todo[c]--;
            drv_serial[c]++;
          end
          if (drv_todo[c] > 0) begin
            // next word may follow at once or after a gap
            if ((rnd() % 100) < drv_gap[c]) begin
              ckpt_valid[c] <= 1'b0;
            end else begin
              ckpt_data[c] <= {8'(c), 8'(drv_serial[c]), 8'(drv_idx[c]), 8'(rnd()), rnd()};
            end
          end else begin
            ckpt_valid[c] <= 1'b0;
          end
        end
      end
    end
  end

  // reference model and checks
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCores; c++) begin
        m_pend_cnt[c] = 0;
        m_com_valid[c] = 0;
        m_drop[c] = 0;
        m_reg_xfer[c] = 0;
        m_reg_stale[c] = 0;
        m_ready_prev[c] = 0;
        m_inj_wait[c] = 0;
      end
      for (int p = 0; p < NumPairs; p++) begin
        m_rs_active[p] = 0;
      end
    end else begin
      cycle++;
      check_outputs();
      update_model();
    end
  end

  task automatic check_outputs();
    int exp_ecc_core  [NumPairs];
    bit exp_ecc_double[NumPairs];
    int exp_ecc_word  [NumPairs];
    int exp_seen      [NumPairs];
    int exp_corr      [NumPairs];
    int reporting;
    for (int p = 0; p < NumPairs; p++) begin
      exp_ecc_core[p]   = -1;
      exp_ecc_double[p] = 0;
      exp_ecc_word[p]   = 0;
      exp_seen[p]       = 0;
      exp_corr[p]       = 0;
    end

    for (int p = 0; p < NumPairs; p++) begin
      bit exp_done;
      exp_done = (m_pend_cnt[2*p] == CkptWords) && (m_pend_cnt[2*p+1] == CkptWords);
      if (done[p] !== exp_done) begin
        $error("pair %0d done %0b expected %0b", p, done[p], exp_done);
        errors++;
      end
    end

    for (int c = 0; c < NumCores; c++) begin
      int p;
      bit exp_free;
      p = c / 2;
      exp_free = (m_pend_cnt[c] == 0) && !m_drop[c];
      if (free[c] !== exp_free) begin
        $error("core %0d free %0b expected %0b", c, free[c], exp_free);
        errors++;
      end
      if (!m_rs_active[p] && !restore_start[p]) begin
        bit exp_ready;
        exp_ready = m_drop[c] || ((m_pend_cnt[c] < CkptWords) &&
                                  !(m_ready_prev[c] && (m_pend_cnt[c] == CkptWords - 1)));
        if (ckpt_ready[c] !== exp_ready) begin
          $error("core %0d ready %0b expected %0b pend %0d drop %0b spare %0d rd %0b", c,
                 ckpt_ready[c], exp_ready, m_pend_cnt[c], m_drop[c], dut.spare_q[c],
                 dut.rd_issue[p]);
          errors++;
        end
        if (ckpt_valid[c] && !exp_ready) begin
          stalls_seen++;
        end
      end
    end

    // restore stream of every pair
    for (int p = 0; p < NumPairs; p++) begin
      longint off;
      int     k;
      bit     exp_valid;
      bit     exp_err;
      bit     exp_rdone;
      exp_valid = 0;
      exp_err = 0;
      exp_rdone = 0;
      k = -1;
      if (m_rs_active[p]) begin
        off = cycle - m_rs_start[p];
        k   = int'(off) - FirstOut;
        if (k >= 0 && k < m_rs_stop[p]) begin
          exp_valid = 1;
        end
        if (k == m_rs_stop[p] && m_rs_stop[p] < CkptWords) begin
          exp_err = 1;
        end
        if (k == CkptWords && m_rs_stop[p] == CkptWords) begin
          exp_rdone = 1;
        end
        if (k >= 0 && k < CkptWords && k <= m_rs_stop[p]) begin
          for (int r = 0; r < 2; r++) begin
            int c;
            c = 2 * p + r;
            if (m_com_flip[c][k] == FlipDouble || m_com_flip[c][k] == FlipSingle) exp_seen[p]++;
            if (m_com_flip[c][k] == FlipSingle) exp_corr[p]++;
            if (m_com_flip[c][k] == FlipDouble && !exp_ecc_double[p]) begin
              exp_ecc_core[p]   = c;
              exp_ecc_double[p] = 1;
              exp_ecc_word[p]   = k;
            end
          end
          for (int r = 0; r < 2; r++) begin
            int c;
            c = 2 * p + r;
            if (m_com_flip[c][k] == FlipSingle && exp_ecc_core[p] < 0) begin
              exp_ecc_core[p] = c;
              exp_ecc_word[p] = k;
            end
          end
        end
      end
      for (int r = 0; r < 2; r++) begin
        int c;
        c = 2 * p + r;
        if (restore_valid[c] !== exp_valid) begin
          $error("core %0d restore_valid %0b expected %0b (word %0d)", c, restore_valid[c],
                 exp_valid, k);
          errors++;
        end else if (exp_valid && restore_data[c] !== m_com_data[c][k]) begin
          $error("core %0d restore word %0d is %h expected %h", c, k, restore_data[c],
                 m_com_data[c][k]);
          errors++;
        end
      end
      if (restore_err[p] !== exp_err) begin
        $error("pair %0d restore_err %0b expected %0b", p, restore_err[p], exp_err);
        errors++;
      end
      if (restore_done[p] !== exp_rdone) begin
        $error("pair %0d restore_done %0b expected %0b", p, restore_done[p], exp_rdone);
        errors++;
      end
      if (exp_rdone || exp_err) begin
        m_rs_active[p] = 0;
        rs_count[p]++;
      end
    end

    // ecc report of every pair, each with its own errors only
    reporting = 0;
    for (int p = 0; p < NumPairs; p++) begin
      if (exp_ecc_core[p] < 0) begin
        if (ecc[p].valid !== 1'b0) begin
          $error("pair %0d unexpected ecc report %p", p, ecc[p]);
          errors++;
        end
        continue;
      end
      reporting++;
      if (ecc[p].valid !== 1'b1 || ecc[p].kind != ErrCkptEcc || ecc[p].pair != pair_t'(p)
          || ecc[p].corrected !== !exp_ecc_double[p]
          || ecc[p].addr != addr_t'(128 * exp_ecc_core[p] + exp_ecc_word[p])
          || ecc[p].syndrome === 'x) begin
        $error("pair %0d ecc report %p expected core %0d word %0d double %0b", p, ecc[p],
               exp_ecc_core[p], exp_ecc_word[p], exp_ecc_double[p]);
        errors++;
      end
      // further errors of the pair and cycle
      if (ecc[p].multi !== (exp_seen[p] > 1)
          || int'(ecc[p].corr_extra) != exp_corr[p] - (exp_ecc_double[p] ? 0 : 1)) begin
        $error("pair %0d ecc report multi %0b extra %0d, expected %0d errors with %0d corrected",
               p, ecc[p].multi, ecc[p].corr_extra, exp_seen[p], exp_corr[p]);
        errors++;
      end
      if (exp_seen[p] > 1) begin
        rs_multi++;
        if (exp_ecc_double[p] && exp_corr[p] > 0) rs_mixed++;
      end
      if (exp_ecc_double[p]) begin
        rs_uncorr++;
      end else begin
        rs_corrected++;
      end
    end
    if (reporting > 1) rs_two_pairs++;

    // injection acknowledge
    if (inj_done) begin
      inj_seen++;
      if (cycle != m_inj_done_at) begin
        $error("inj_done at cycle %0d expected %0d", cycle, m_inj_done_at);
        errors++;
      end
    end
  endtask

  task automatic update_model();
    for (int p = 0; p < NumPairs; p++) begin
      if (restore_start[p]) begin
        if (!m_com_valid[2*p] || !m_com_valid[2*p+1]) begin
          $error("testbench restored pair %0d without a committed checkpoint", p);
          errors++;
        end
        m_rs_active[p] = 1;
        m_rs_start[p]  = cycle;
        m_rs_stop[p]   = CkptWords;
        for (int k = CkptWords - 1; k >= 0; k--) begin
          if (m_com_flip[2*p][k] == FlipDouble || m_com_flip[2*p+1][k] == FlipDouble) begin
            m_rs_stop[p] = k;
          end
        end
      end
    end

    for (int c = 0; c < NumCores; c++) begin
      int p;
      bit accept;
      p = c / 2;
      accept = m_reg_xfer[c] && !m_reg_stale[c] && !m_drop[c] && !discard[p];
      if (commit[p]) begin
        if (m_pend_cnt[c] != CkptWords) begin
          $error("testbench committed pair %0d before both checkpoints were complete", p);
          errors++;
        end
        commits++;
        m_com_valid[c] = 1;
        for (int k = 0; k < CkptWords; k++) begin
          m_com_data[c][k] = m_pend_data[c][k];
          m_com_flip[c][k] = m_pend_flip[c][k];
        end
      end
      if (restore_start[p]) begin
        m_pend_cnt[c] = 0;
        m_drop[c] = 0;
      end else if (discard[p]) begin
        m_pend_cnt[c] = 0;
        m_drop[c] = 1;
      end else if (commit[p]) begin
        m_pend_cnt[c] = 0;
      end else if (accept) begin
        if (m_pend_cnt[c] >= CkptWords) begin
          $error("core %0d word accepted into a full buffer", c);
          errors++;
        end else begin
          m_pend_data[c][m_pend_cnt[c]] = m_reg_data[c];
          m_pend_flip[c][m_pend_cnt[c]] = FlipNone;
          if (m_inj_wait[c]) begin
            m_pend_flip[c][m_pend_cnt[c]] = m_inj_kind[c];
            m_inj_wait[c] = 0;
            m_inj_done_at = cycle + 2;
          end
          m_pend_cnt[c]++;
        end
      end else if (m_drop[c] && !m_reg_xfer[c]) begin
        m_drop[c] = 0;
      end
      m_reg_xfer[c] = ckpt_valid[c] && ckpt_ready[c];
      m_reg_stale[c] = discard[p];
      m_reg_data[c] = ckpt_data[c];
      m_ready_prev[c] = ckpt_ready[c];
    end
  endtask

  // stimulus helpers, all at the falling edge
  task automatic stream(int p, int count);
    drv_todo[2*p] += count;
    drv_todo[2*p+1] += count;
  endtask

  task automatic wait_done(int p);
    int guard;
    guard = 0;
    do begin
      @(negedge clk);
      guard++;
    end while (!((m_pend_cnt[2*p] == CkptWords) && (m_pend_cnt[2*p+1] == CkptWords)) &&
               guard < 2000);
    if (guard >= 2000) begin
      $error("pair %0d checkpoints never completed", p);
      errors++;
    end
  endtask

  task automatic wait_idle(int p);
    while (drv_todo[2*p] != 0 || drv_todo[2*p+1] != 0 || ckpt_valid[2*p] || ckpt_valid[2*p+1]) begin
      @(negedge clk);
    end
  endtask

  task automatic commit_pair(int p, bit with_discard);
    @(negedge clk);
    commit[p]  = 1'b1;
    discard[p] = with_discard;
    @(negedge clk);
    commit[p]  = 1'b0;
    discard[p] = 1'b0;
  endtask

  // halt: discard, the cores drop their streams a little later
  task automatic halt_pair(int p, bit with_commit);
    @(negedge clk);
    discard[p] = 1'b1;
    commit[p]  = with_commit;
    for (int r = 0; r < 2; r++) begin
      drv_halt[2*p+r]   = 1;
      drv_linger[2*p+r] = rnd() % 3;
    end
    @(negedge clk);
    discard[p] = 1'b0;
    commit[p]  = 1'b0;
    repeat (4) @(negedge clk);
    for (int r = 0; r < 2; r++) begin
      drv_halt[2*p+r] = 0;
    end
  endtask

  task automatic restore_pair(int p);
    int count_before;
    count_before = rs_count[p];
    @(negedge clk);
    restore_next[p] = 1'b1;
    @(negedge clk);
    restore_start[p] = 1'b1;
    restore_next[p] = 1'b0;
    @(negedge clk);
    restore_start[p] = 1'b0;
    while (rs_count[p] == count_before) begin
      @(negedge clk);
    end
    repeat (rnd() % 3) @(negedge clk);
  endtask

  semaphore inj_lock;

  // arm one flip for the first word of the core's next checkpoint
  task automatic arm_one(int p, int r, int kind);
    @(negedge clk);
    m_inj_wait[2*p+r] = 1;
    m_inj_kind[2*p+r] = kind;
    inj_expected++;
    inj.arm = 1'b1;
    inj.target = InjCkpt;
    inj.pair = pair_t'(p);
    inj.core = 1'(r);
    inj.double_bit = kind == FlipDouble;
    inj.bit_pos = 7'(rnd() % 128);
    drv_todo[2*p+r] += 1;
    while (!inj_done) begin
      @(negedge clk);
    end
    // the register clears arm one cycle late, which must not inject again
    @(negedge clk);
    inj.arm = 1'b0;
  endtask

  task automatic inject(int p, int r, int kind);
    inj_lock.get(1);
    wait_idle(p);
    arm_one(p, r, kind);
    drv_todo[2*p+1-r] += 1;
    inj_lock.put(1);
  endtask

  // flips in the same word of both cores, reported in core order
  task automatic inject_both(int p, int kind_main, int kind_chk);
    inj_lock.get(1);
    wait_idle(p);
    arm_one(p, 0, kind_main);
    arm_one(p, 1, kind_chk);
    inj_lock.put(1);
  endtask

  // one pair's sequence of epochs
  task automatic run_pair(int p);
    stream(p, 1);
    wait_done(p);
    commit_pair(p, 0);
    for (int round = 0; round < Rounds; round++) begin
      int pick;
      pick = rnd() % 9;
      drv_gap[2*p] = (rnd() % 2) ? 0 : rnd() % 40;
      drv_gap[2*p+1] = (rnd() % 2) ? 0 : rnd() % 40;
      case (pick)
        0, 1: begin
          // plain epoch
          stream(p, 1);
          wait_done(p);
          repeat (rnd() % 4) @(negedge clk);
          commit_pair(p, 0);
        end
        2: begin
          // the next checkpoint waits for the commit
          stream(p, 2);
          wait_done(p);
          repeat (10 + rnd() % 30) @(negedge clk);
          commit_pair(p, 0);
          wait_done(p);
          commit_pair(p, 0);
        end
        3: begin
          // partial checkpoint dropped, then restored
          stream(p, 1);
          repeat (rnd() % 120) @(negedge clk);
          halt_pair(p, 0);
          wait_idle(p);
          restore_pair(p);
        end
        4: begin
          // commit and rollback in the same cycle
          stream(p, 1);
          wait_done(p);
          halt_pair(p, 1);
          wait_idle(p);
          restore_pair(p);
        end
        5: begin
          // corrected error on restore
          inject(p, rnd() % 2, FlipSingle);
          wait_done(p);
          commit_pair(p, 0);
          halt_pair(p, 0);
          restore_pair(p);
        end
        6: begin
          // uncorrectable error on restore, then a clean epoch
          inject(p, rnd() % 2, FlipDouble);
          wait_done(p);
          commit_pair(p, 0);
          halt_pair(p, 0);
          restore_pair(p);
          stream(p, 1);
          wait_done(p);
          commit_pair(p, 0);
        end
        7: begin
          inject_both(p, FlipSingle + rnd() % 2, FlipSingle + rnd() % 2);
          wait_done(p);
          commit_pair(p, 0);
          halt_pair(p, 0);
          restore_pair(p);
          stream(p, 1);
          wait_done(p);
          commit_pair(p, 0);
        end
        default: begin
          // commit with one core late to start
          drv_todo[2*p] += 1;
          repeat (rnd() % 100) @(negedge clk);
          drv_todo[2*p+1] += 1;
          wait_done(p);
          commit_pair(p, 0);
          halt_pair(p, 0);
          restore_pair(p);
        end
      endcase
    end
    wait_idle(p);
  endtask

  // errors in the first words of two pairs, read back by restores that start in one cycle
  task automatic two_pairs(int p, int q);
    int pairs[2];
    int restores[2];
    pairs = '{p, q};
    foreach (pairs[i]) begin
      case (rnd() % 3)
        0: inject(pairs[i], rnd() % 2, FlipSingle);
        1: inject(pairs[i], rnd() % 2, FlipDouble);
        default: inject_both(pairs[i], FlipSingle + rnd() % 2, FlipSingle + rnd() % 2);
      endcase
    end
    wait_done(p);
    wait_done(q);

    @(negedge clk);
    commit[p] = 1'b1;
    commit[q] = 1'b1;
    @(negedge clk);
    commit[p]  = 1'b0;
    commit[q]  = 1'b0;
    discard[p] = 1'b1;
    discard[q] = 1'b1;
    @(negedge clk);
    discard[p] = 1'b0;
    discard[q] = 1'b0;

    restores   = '{rs_count[p], rs_count[q]};
    @(negedge clk);
    restore_next[p] = 1'b1;
    restore_next[q] = 1'b1;
    @(negedge clk);
    restore_start[p] = 1'b1;
    restore_start[q] = 1'b1;
    restore_next[p] = 1'b0;
    restore_next[q] = 1'b0;
    @(negedge clk);
    restore_start[p] = 1'b0;
    restore_start[q] = 1'b0;
    while (rs_count[p] == restores[0] || rs_count[q] == restores[1]) begin
      @(negedge clk);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng = 64'(seed);
    errors = 0;
    cycle = 0;
    inj_seen = 0;
    inj_expected = 0;
    commits = 0;
    stalls_seen = 0;
    rs_corrected = 0;
    rs_uncorr = 0;
    rs_multi = 0;
    rs_mixed = 0;
    rs_two_pairs = 0;
    inj_lock = new(1);
    rst_n = 1'b0;
    early_rst_n = 1'b0;
    commit = '0;
    discard = '0;
    restore_start = '0;
    restore_next = '0;
    inj = '0;
    ckpt_data = '0;
    for (int c = 0; c < NumCores; c++) begin
      drv_todo[c] = 0;
      drv_halt[c] = 0;
      drv_linger[c] = 0;
      drv_gap[c] = 0;
      drv_serial[c] = 0;
    end
    for (int p = 0; p < NumPairs; p++) begin
      rs_count[p] = 0;
    end
    repeat (2) @(negedge clk);
    early_rst_n = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;

    for (int p = 0; p < NumPairs; p++) begin
      automatic int pp = p;
      fork
        run_pair(pp);
      join_none
    end
    wait fork;
    repeat (5) @(negedge clk);

    // reset in the middle of every stream, then a word in the first cycle after it
    for (int p = 0; p < NumPairs; p++) begin
      stream(p, 1);
    end
    repeat (10 + rnd() % 50) @(negedge clk);
    #2;
    rst_n = 1'b0;
    early_rst_n = 1'b0;
    repeat (2) @(negedge clk);
    early_rst_n = 1'b1;
    @(negedge clk);
    if (ckpt_ready !== '0 && ckpt_ready !== '1) begin
      $error("ready not settled in reset");
      errors++;
    end
    for (int c = 0; c < NumCores; c++) begin
      drv_todo[c] = 1;
      drv_gap[c]  = 0;
    end
    rst_n = 1'b1;
    ckpt_valid = '1;
    for (int c = 0; c < NumCores; c++) begin
      ckpt_data[c] = {8'(c), 8'(drv_serial[c]), 8'(0), 8'(rnd()), rnd()};
    end
    #1;
    if (ckpt_ready !== '1 || free !== '1 || done !== '0 || restore_valid !== '0) begin
      $error("outputs after reset: ready %b free %b done %b restore %b", ckpt_ready, free, done,
             restore_valid);
      errors++;
    end
    repeat (2) @(posedge clk);
    #1;
    if (m_pend_cnt[0] != 1) begin
      $error("word in the first cycle after reset not taken");
      errors++;
    end
    for (int p = 0; p < NumPairs; p++) begin
      automatic int pp = p;
      fork
        begin
          wait_done(pp);
          commit_pair(pp, 0);
          run_pair(pp);
        end
      join_none
    end
    wait fork;
    repeat (5) @(negedge clk);

    if (NumPairs > 1) begin
      for (int n = 0; n < 16; n++) begin
        int p;
        int q;
        p = rnd() % NumPairs;
        q = (p + 1 + rnd() % (NumPairs - 1)) % NumPairs;
        two_pairs(p, q);
      end
      repeat (5) @(negedge clk);
    end

    // every behaviour must have been seen
    if (inj_seen != inj_expected || inj_expected == 0) begin
      $error("inj_done seen %0d times for %0d injections", inj_seen, inj_expected);
      errors++;
    end
    if (rs_corrected == 0 || rs_uncorr == 0 || stalls_seen == 0 || rs_multi == 0 || rs_mixed == 0
        || (NumPairs > 1 && rs_two_pairs == 0)) begin
      $error(
          "coverage hole: corrected %0d uncorrectable %0d stalls %0d multi %0d mixed %0d two pairs %0d",
          rs_corrected, rs_uncorr, stalls_seen, rs_multi, rs_mixed, rs_two_pairs);
      errors++;
    end
    $display(
        "commits %0d restores %0p corrected %0d uncorrectable %0d several %0d mixed %0d two pairs %0d stall cycles %0d",
        commits, rs_count, rs_corrected, rs_uncorr, rs_multi, rs_mixed, rs_two_pairs, stalls_seen);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", Watchdog);
  end

endmodule
