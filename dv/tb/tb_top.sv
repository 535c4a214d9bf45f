`include "eb_assert.svh"

module tb_top;
  import eb_pkg::*;
  import eb_env_pkg::*;

  localparam longint unsigned WindowBase = PairWindowBase;
  localparam longint unsigned WindowSize = PairWindowSize;
  localparam int unsigned FairWindow = 10000;

  // register map
  localparam logic [ApbAddrW-1:0] RegId = 16'h000;
  localparam logic [ApbAddrW-1:0] RegPairBase = 16'h100;
  localparam int unsigned PairStride = 16'h40;
  localparam int unsigned OffCtrl = 16'h00;
  localparam int unsigned OffBudget = 16'h04;
  localparam int unsigned OffWeight = 16'h08;
  localparam int unsigned OffLineLimit = 16'h10;
  localparam int unsigned OffTimeout = 16'h1C;
  localparam int unsigned OffStatus = 16'h20;
  localparam int unsigned OffCommits = 16'h24;
  localparam int unsigned OffRollbacks = 16'h28;
  localparam logic [ApbAddrW-1:0] RegFwBase = 16'h400;
  localparam logic [ApbAddrW-1:0] RegErrInject = 16'ha00;
  localparam int unsigned ErrTargetForced = 6;
  localparam logic [31:0] IdValue = 32'h4542_0100;

  logic                           clk;
  logic                           rst_n;

  core_req_t       [NumCores-1:0] core_req;
  core_rsp_t       [NumCores-1:0] core_rsp;
  ctrl_in_t        [NumCores-1:0] ctrl_in;
  ctrl_out_t       [NumCores-1:0] ctrl_out;
  mgr_req_t                       mgr_req;
  mgr_rsp_t                       mgr_rsp;
  apb_req_t                       apb_req;
  apb_rsp_t                       apb_rsp;
  logic            [ NumIrqs-1:0] irq;
  logic            [NumPairs-1:0] nmi;
  logic                           fault_n;

  string                          test_name;
  bit                             test_names[string];
  bit                             dispatched;
  int unsigned                    seed;
  longint unsigned                max_cycles;
  string                          case_dir;
  string                          program_of    [NumPairs];
  bit                             pair_on       [NumPairs];
  int unsigned                    weight_of     [NumPairs];
  int unsigned                    line_limit_of [NumPairs];

  // skew and replication occupancy seen at the core ports
  longint signed                  skew_now      [NumPairs];
  longint signed                  repl_now      [NumPairs];
  longint signed                  skew_max      [NumPairs];
  longint signed                  repl_max      [NumPairs];
  longint unsigned                skew_full_waits[NumPairs];
  longint unsigned                ckpt_words_seen[NumCores];
  longint unsigned                ckpt_words_at_marker[NumCores][$];
  longint unsigned                repl_full_waits[NumPairs];

  // drain use while committed data waits
  longint unsigned                wait_cycles;
  longint unsigned                busy_cycles;
  bit                             measure_drain;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial irq = '0;

  // inputs seen by the block, replaced for a moment between clock edges by the port probe
  bit                             probe_on;
  core_req_t       [NumCores-1:0] probe_core_req;
  ctrl_in_t        [NumCores-1:0] probe_ctrl_in;
  mgr_rsp_t                       probe_mgr_rsp;
  apb_req_t                       probe_apb_req;
  logic            [ NumIrqs-1:0] probe_irq;

  initial probe_on = 0;

  eb_top u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .core_req_i(probe_on ? probe_core_req : core_req),
      .core_rsp_o(core_rsp),
      .ctrl_i    (probe_on ? probe_ctrl_in : ctrl_in),
      .ctrl_o    (ctrl_out),
      .mgr_req_o (mgr_req),
      .mgr_rsp_i (probe_on ? probe_mgr_rsp : mgr_rsp),
      .apb_req_i (probe_on ? probe_apb_req : apb_req),
      .apb_rsp_o (apb_rsp),
      .irq_i     (probe_on ? probe_irq : irq),
      .nmi_o     (nmi),
      .fault_no  (fault_n)
  );

  for (genvar c = 0; c < NumCores; c++) begin : g_core
    eb_core_model #(
        .CoreIdx(c)
    ) u_core (
        .clk_i     (clk),
        .rst_ni    (rst_n),
        .core_req_o(core_req[c]),
        .core_rsp_i(core_rsp[c]),
        .ctrl_o    (ctrl_in[c]),
        .ctrl_i    (ctrl_out[c])
    );
  end

  eb_axi_mem u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .mgr_req_i(mgr_req),
      .mgr_rsp_o(mgr_rsp)
  );

  eb_apb_driver u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_o(apb_req),
      .apb_rsp_i(apb_rsp)
  );

  // cycle count, watchdog and per-cycle monitors
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      fail($sformatf("watchdog: test %s still running after %0d cycles", test_name, max_cycles));
      dump_ports();
      dump_status();
      finish_test();
    end
  end

  // a run where no core retires inside its program and the manager port is idle for
  // ProgressLimit cycles is stuck, so it ends there instead of at the watchdog
  localparam longint unsigned ProgressLimit = 40000;
  longint unsigned last_progress;
  count_t          last_retired[NumCores];

  always @(posedge clk) begin
    bit running;
    running = 0;
    for (int c = 0; c < NumCores; c++) begin
      if (core_run[c]) running = 1;
      if (ctrl_in[c].retired !== last_retired[c]) begin
        last_retired[c] = ctrl_in[c].retired;

        // a core past the end of its program only counts up to its limit
        if (traces[c/2] != null && ctrl_in[c].retired <= traces[c/2].n + 64) last_progress = cycle;
      end
    end
    if (u_mem.last_activity > last_progress) last_progress = u_mem.last_activity;
    if (!rst_n || !running) last_progress = cycle;
    if (cycle - last_progress > ProgressLimit) begin
      fail($sformatf("no core retired and the manager port was idle for %0d cycles", ProgressLimit));
      dump_ports();
      dump_status();
      finish_test();
    end
  end

  // nothing is accepted while reset is asserted, each port reported once. The first edge is
  // left out: from a random start a register whose reset comes from a synchronizer stage that
  // already reads low sees no reset edge, and the simulator clears it only at that first edge,
  // where silicon holds it cleared from the assertion on.
  bit reset_flagged[NumCores+1];

  initial for (int i = 0; i <= NumCores; i++) reset_flagged[i] = 0;

  always @(posedge clk) begin
    if (!rst_n && cycle != 0) begin
      for (int c = 0; c < NumCores; c++) begin
        if (!reset_flagged[c] && (core_rsp[c].aw_ready !== 1'b0 || core_rsp[c].w_ready !== 1'b0 ||
            core_rsp[c].ar_ready !== 1'b0 || ctrl_out[c].ckpt_ready !== 1'b0))
          fail($sformatf(
               "core port %0d ready while reset is asserted (aw %b w %b ar %b ckpt %b)",
               c,
               core_rsp[c].aw_ready,
               core_rsp[c].w_ready,
               core_rsp[c].ar_ready,
               ctrl_out[c].ckpt_ready
               ));
        if (core_rsp[c].aw_ready !== 1'b0 || core_rsp[c].w_ready !== 1'b0 ||
            core_rsp[c].ar_ready !== 1'b0 || ctrl_out[c].ckpt_ready !== 1'b0)
          reset_flagged[c] = 1;
      end
      for (int c = 0; c < NumCores; c++) begin
        if (!reset_flagged[c] && (core_rsp[c].r_valid !== 1'b0 || core_rsp[c].b_valid !== 1'b0 ||
            ctrl_out[c].restore_valid !== 1'b0 || ctrl_out[c].restart !== 1'b0 ||
            ctrl_out[c].irq_valid !== 1'b0)) begin
          fail($sformatf("core port %0d valid output while reset is asserted", c));
          reset_flagged[c] = 1;
        end
      end
      if (!reset_flagged[NumCores] &&
          (mgr_req.aw_valid !== 1'b0 || mgr_req.w_valid !== 1'b0 || mgr_req.ar_valid !== 1'b0 ||
           apb_rsp.pready !== 1'b0 || nmi !== '0 || fault_n !== 1'b1)) begin
        fail($sformatf(
             "manager valid, PREADY, NMI or fault_n active while reset is asserted (PREADY %b)",
             apb_rsp.pready
             ));
        reset_flagged[NumCores] = 1;
      end
    end
  end

  // control outputs known through reset and the first cycles after it (+known_after_reset),
  // for netlist runs that start from x
  localparam int unsigned KnownWindow = 16;
  bit              known_check;
  int unsigned     since_reset = KnownWindow;
  longint unsigned known_checks;

  initial known_check = $test$plusargs("known_after_reset");

  always @(posedge clk) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < KnownWindow) since_reset <= since_reset + 1;
  end

  always @(negedge clk) begin
    if (known_check && since_reset < KnownWindow) begin
      known_checks++;
      for (int c = 0; c < NumCores; c++) begin
        if ($isunknown({core_rsp[c].aw_ready, core_rsp[c].w_ready, core_rsp[c].b_valid,
                        core_rsp[c].ar_ready, core_rsp[c].r_valid}))
          fail($sformatf("core port %0d handshake unknown %0d cycles after reset", c, since_reset));
        if ($isunknown({ctrl_out[c].limit, ctrl_out[c].close_req, ctrl_out[c].ckpt_ready,
                        ctrl_out[c].restore_valid, ctrl_out[c].halt, ctrl_out[c].restart,
                        ctrl_out[c].irq_valid}))
          fail($sformatf("control port %0d output unknown %0d cycles after reset", c, since_reset));
      end
      if ($isunknown({mgr_req.aw_valid, mgr_req.w_valid, mgr_req.b_ready, mgr_req.ar_valid,
                      mgr_req.r_ready}))
        fail($sformatf("manager handshake unknown %0d cycles after reset", since_reset));
      if ($isunknown({apb_rsp.pready, apb_rsp.pslverr, nmi, fault_n}))
        fail($sformatf("PREADY, PSLVERR, NMI or fault_n unknown %0d cycles after reset",
                       since_reset));
    end
  end

  final if (known_check && known_checks == 0) $error("no control output was checked after reset");

  // core-side events the directed tests count: a marker while a write waits, a read of the
  // last stored line within 4 cycles of a marker, a store that waited for acceptance
  longint unsigned marker_write_waits[NumCores];
  longint unsigned marker_reads_after[NumCores];
  longint unsigned store_waits[NumCores];
  longint unsigned last_store_line[NumCores];
  longint unsigned last_marker_cycle[NumCores];

  always @(posedge clk) begin
    for (int c = 0; c < NumCores; c++) begin
      if (!rst_n) begin
        marker_write_waits[c] = 0;
        marker_reads_after[c] = 0;
        store_waits[c] = 0;
        last_marker_cycle[c] = 0;
      end else begin
        if (ctrl_in[c].marker) last_marker_cycle[c] = cycle;
        if (ctrl_in[c].marker && core_req[c].aw_valid) marker_write_waits[c]++;
        if ((core_req[c].aw_valid && !core_rsp[c].aw_ready) ||
            (core_req[c].w_valid && !core_rsp[c].w_ready))
          store_waits[c]++;
        if (core_req[c].aw_valid && core_rsp[c].aw_ready)
          last_store_line[c] = longint'(core_req[c].aw.addr) >> LineOffW;
        if (core_req[c].ar_valid && core_rsp[c].ar_ready && last_marker_cycle[c] != 0 &&
            cycle - last_marker_cycle[c] <= 4 &&
            (longint'(core_req[c].ar.addr) >> LineOffW) == last_store_line[c])
          marker_reads_after[c]++;
      end
    end
  end

  // K1: a core presents one request at a time
  for (genvar c = 0; c < NumCores; c++) begin : g_k1
    a_one_request :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(core_req[c].ar_valid && (core_req[c].aw_valid || core_req[c].w_valid)))
    else fail($sformatf("core %0d presents a read and a write at once (K1)", c));
  end

  // checkpoint words accepted per core since reset
  always @(posedge clk) begin
    for (int c = 0; c < NumCores; c++) begin
      if (!rst_n) begin
        ckpt_words_seen[c] = 0;
        ckpt_words_at_marker[c].delete();
      end else begin
        if (ctrl_in[c].marker) ckpt_words_at_marker[c].push_back(ckpt_words_seen[c]);
        if (ctrl_in[c].ckpt_valid && ctrl_out[c].ckpt_ready) ckpt_words_seen[c]++;
      end
    end
  end

  always @(posedge clk) begin
    // the block drops both FIFOs at reset
    if (!rst_n) begin
      for (int p = 0; p < NumPairs; p++) begin
        skew_now[p] = 0;
        repl_now[p] = 0;
      end
    end
    if (rst_n) begin
      for (int p = 0; p < NumPairs; p++) begin
        if (ctrl_out[2*p].restart || ctrl_out[2*p].halt) begin
          skew_now[p] = 0;
          repl_now[p] = 0;
        end else begin
          if (core_req[2*p].w_valid && core_rsp[2*p].w_ready) skew_now[p]++;
          if (core_req[2*p+1].w_valid && core_rsp[2*p+1].w_ready) skew_now[p]--;
          if (core_rsp[2*p].r_valid && core_req[2*p].r_ready) repl_now[p]++;
          if (core_rsp[2*p+1].r_valid && core_req[2*p+1].r_ready) repl_now[p]--;
        end
        if (skew_now[p] == longint'(SkewDepth) && core_req[2*p].w_valid && !core_rsp[2*p].w_ready)
          skew_full_waits[p]++;
        if (repl_now[p] == longint'(ReplDepth) && reads_out[2*p] > 0 && !core_rsp[2*p].r_valid)
          repl_full_waits[p]++;
        if (skew_now[p] > skew_max[p]) skew_max[p] = skew_now[p];
        if (repl_now[p] > repl_max[p]) repl_max[p] = repl_now[p];
      end
      if (measure_drain) begin
        longint unsigned waiting;
        waiting = 0;
        for (int p = 0; p < NumPairs; p++) if (pair_on[p]) waiting += refs[p].waiting_bytes();
        if (waiting > 0) begin
          wait_cycles++;
          if (mgr_req.w_valid && mgr_rsp.w_ready) busy_cycles++;
        end
      end
    end
  end

  // per-cycle trace of one pair (+trace_pair=N)
  int trace_pair = -1;

  initial if (!$value$plusargs("trace_pair=%d", trace_pair)) trace_pair = -1;

  for (genvar p = 0; p < NumPairs; p++) begin : g_trace
    always @(posedge clk) begin
      if (rst_n && trace_pair == p)
        $display(
            "trace %0d: retired %0d/%0d limit %0d/%0d stall %0d/%0d ar %0b%0b/%0b%0b r %0b%0b/%0b%0b reads %0d/%0d skew %0d repl %0d",
            cycle,
            ctrl_in[2*p].retired,
            ctrl_in[2*p+1].retired,
            ctrl_out[2*p].limit,
            ctrl_out[2*p+1].limit,
            g_core[2*p+1].u_core.stall_left,
            g_core[2*p+1].u_core.stall_next,
            core_req[2*p].ar_valid,
            core_rsp[2*p].ar_ready,
            core_req[2*p+1].ar_valid,
            core_rsp[2*p+1].ar_ready,
            core_rsp[2*p].r_valid,
            core_req[2*p].r_ready,
            core_rsp[2*p+1].r_valid,
            core_req[2*p+1].r_ready,
            reads_out[2*p],
            reads_out[2*p+1],
            skew_now[p],
            repl_now[p]
        );
      for (int c = 2 * p; c < 2 * p + 2; c++)
      if (rst_n && trace_pair == p && core_req[c].ar_valid)
        $display(
            "trace %0d: core %0d ar id %0d addr 0x%0h len %0d ready %0b",
            cycle,
            c,
            core_req[c].ar.id,
            core_req[c].ar.addr,
            core_req[c].ar.len,
            core_rsp[c].ar_ready
        );
    end
  end

  // control port rules towards the cores
  for (genvar c = 0; c < NumCores; c++) begin : g_ctrl_check
    a_restore_in_halt :
    assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_out[c].restore_valid |-> ctrl_out[c].halt)
    else fail($sformatf("restore word to core %0d while not halted", c));
    a_skew :
    assert property (@(posedge clk) disable iff (!rst_n)
      (c % 2 == 1) || skew_now[c/2] <= longint'(SkewDepth))
    else
      fail($sformatf("pair %0d main core %0d write beats ahead of its checker", c / 2, skew_now[c/2]
           ));
    a_repl :
    assert property (@(posedge clk) disable iff (!rst_n)
      (c % 2 == 1) || repl_now[c/2] <= longint'(ReplDepth))
    else fail($sformatf("pair %0d replication holds %0d beats", c / 2, repl_now[c/2]));
  end

  task automatic dump_ports();
    for (int c = 0; c < NumCores; c++)
      $display(
          "core %0d: retired %0d limit %0d close %0b halt %0b ack %0b | ar %0b/%0b aw %0b/%0b w %0b/%0b ckpt %0b/%0b | r %0b b %0b",
          c,
          ctrl_in[c].retired,
          ctrl_out[c].limit,
          ctrl_out[c].close_req,
          ctrl_out[c].halt,
          ctrl_in[c].halt_ack,
          core_req[c].ar_valid,
          core_rsp[c].ar_ready,
          core_req[c].aw_valid,
          core_rsp[c].aw_ready,
          core_req[c].w_valid,
          core_rsp[c].w_ready,
          ctrl_in[c].ckpt_valid,
          ctrl_out[c].ckpt_ready,
          core_rsp[c].r_valid,
          core_rsp[c].b_valid
      );
    $display("manager: aw %0b/%0b w %0b/%0b ar %0b/%0b, writes out %0d reads out %0d",
             mgr_req.aw_valid, mgr_rsp.aw_ready, mgr_req.w_valid, mgr_rsp.w_ready,
             mgr_req.ar_valid, mgr_rsp.ar_ready, u_mem.writes_out, u_mem.reads_out);
  endtask

  task automatic dump_status();
    for (int p = 0; p < NumPairs; p++) begin
      logic [31:0] status, commits, rollbacks;
      u_apb.read(pair_reg(p, OffStatus), status);
      u_apb.read(pair_reg(p, OffCommits), commits);
      u_apb.read(pair_reg(p, OffRollbacks), rollbacks);
      $display("pair %0d: status 0x%08h (lines %0d, fenced %0b, epoch %0d), commits %0d, rollbacks %0d",
               p, status, status[26:16], status[1], status[7:4], commits, rollbacks);
    end
  endtask

  task automatic finish_test();
    for (int p = 0; p < NumPairs; p++) begin
      if (refs[p] != null)
        $display(
            "pair %0d: markers %0d early closes %0d faults %0d rollbacks %0d restarts %0d worst restart %0d cycles, drained %0d bytes, skew max %0d, replication max %0d",
            p,
            refs[p].markers,
            refs[p].early_closes,
            refs[p].faults_injected,
            refs[p].rollbacks,
            refs[p].restarts,
            refs[p].restart_max,
            refs[p].drained_bytes,
            skew_max[p],
            repl_max[p]
        );
    end
    if (l1_on)
      for (int c = 0; c < NumCores; c++)
      $display("core %0d: L1 hits %0d, fills %0d, most fills outstanding at a halt %0d", c,
               l1_hits[c], l1_fills[c], fills_at_halt_max[c]);
    $display("cycles %0d, manager write beats %0d, most outstanding %0d writes and %0d reads", cycle,
             u_mem.w_beats, u_mem.writes_out_max, u_mem.reads_out_max);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  endtask

  function automatic logic [ApbAddrW-1:0] pair_reg(int unsigned p, int unsigned off);
    return RegPairBase + ApbAddrW'(PairStride * p + off);
  endfunction

  task automatic do_reset(int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic load_programs();
    memory  = new();
    devices = new();
    for (int p = 0; p < NumPairs; p++) begin
      if (!pair_on[p]) continue;
      traces[p] = new();
      void'(traces[p].load($sformatf("%s/%s_p%0d.trace", case_dir, program_of[p], p)));
      memory.load($sformatf("%s/%s_p%0d.mem", case_dir, program_of[p], p));
      refs[p] = new(p, traces[p], WindowBase + WindowSize * p, WindowSize);
    end
  endtask

  task automatic reload_memory();
    memory  = new();
    devices = new();
    for (int p = 0; p < NumPairs; p++)
      if (pair_on[p]) memory.load($sformatf("%s/%s_p%0d.mem", case_dir, program_of[p], p));
  endtask

  task automatic configure();
    logic [31:0] value;
    u_apb.read(RegId, value);
    if (value != IdValue) fail($sformatf("ID reads 0x%08h, expected 0x%08h", value, IdValue));
    for (int p = 0; p < NumPairs; p++) begin
      longint unsigned base;
      int unsigned region;
      if (!pair_on[p]) continue;
      base = WindowBase + WindowSize * p;

      // the device window takes region p ahead of the pair window, because the lowest region decides
      region = dev_regions ? NumPairs + p : p;
      if (dev_regions) begin
        u_apb.write(RegFwBase + ApbAddrW'(16 * p), 32'((base + DevOffset) >> 12));
        u_apb.write(RegFwBase + ApbAddrW'(16 * p + 4), 32'((base + DevOffset + DevSize - 1) >> 12));
        u_apb.write(RegFwBase + ApbAddrW'(16 * p + 8), 32'(1) << p);
        u_apb.write(RegFwBase + ApbAddrW'(16 * p + 12), 32'h3);
      end
      u_apb.write(RegFwBase + ApbAddrW'(16 * region), 32'(base >> 12));
      u_apb.write(RegFwBase + ApbAddrW'(16 * region + 4), 32'((base + WindowSize - 1) >> 12));
      u_apb.write(RegFwBase + ApbAddrW'(16 * region + 8), 32'(1) << p);
      u_apb.write(RegFwBase + ApbAddrW'(16 * region + 12), shared_window[p] ? 32'h5 : 32'h1);
      u_apb.write(pair_reg(p, OffBudget), budget[p]);
      u_apb.write(pair_reg(p, OffWeight), weight_of[p]);
      if (line_limit_of[p] != 0) u_apb.write(pair_reg(p, OffLineLimit), line_limit_of[p]);
      u_apb.read(pair_reg(p, OffWeight), value);
      if (value[7:0] != weight_of[p][7:0])
        fail($sformatf("pair %0d weight reads %0d after writing %0d", p, value[7:0], weight_of[p]));
    end
    for (int p = 0; p < NumPairs; p++)
      if (pair_on[p]) u_apb.write(pair_reg(p, OffCtrl), 32'h1 | (32'(p) << 4));
    u_apb.read(RegId, value);
    if (value != IdValue)
      fail($sformatf("ID reads 0x%08h after configuration, expected 0x%08h", value, IdValue));
  endtask

  task automatic start_cores();
    for (int p = 0; p < NumPairs; p++) begin
      if (!pair_on[p]) continue;
      core_run[2*p]   = 1;
      core_run[2*p+1] = 1;
    end
  endtask

  task automatic stop_cores();
    for (int c = 0; c < NumCores; c++) core_run[c] = 0;
  endtask

  function automatic bit programs_done();
    for (int p = 0; p < NumPairs; p++) if (pair_on[p] && refs[p].horizon < traces[p].n) return 0;
    return 1;
  endfunction

  task automatic wait_done();
    logic [31:0] status;
    bit busy;
    while (!programs_done()) @(posedge clk);

    // the last epoch commits only after its marker and both checkpoints, so wait for every
    // pair's line count (PAIR_STATUS.lines) to reach zero before memory is compared
    do begin
      busy = 1'b0;
      repeat (256) @(posedge clk);
      for (int p = 0; p < NumPairs; p++) begin
        if (!pair_on[p]) continue;
        u_apb.read(pair_reg(p, OffStatus), status);
        if (status[26:16] != '0) busy = 1'b1;
      end
    end while (busy);

    while (u_mem.writes_out != 0 || u_mem.reads_out != 0 || cycle - u_mem.last_activity < 2000)
      @(posedge clk);
  endtask

  // final memory, handler logs and device accesses against the commit logs
  task automatic check_memory();
    for (int p = 0; p < NumPairs; p++) begin
      if (!pair_on[p]) continue;
      void'(refs[p].compare_image(memory));
      void'(refs[p].check_irq_log(memory));
      devices.check_done(p);
    end
  endtask

  task automatic read_counters();
    logic [31:0] commits, rollbacks, status;
    for (int p = 0; p < NumPairs; p++) begin
      if (!pair_on[p]) continue;
      u_apb.read(pair_reg(p, OffCommits), commits);
      u_apb.read(pair_reg(p, OffRollbacks), rollbacks);
      u_apb.read(pair_reg(p, OffStatus), status);
      $display("pair %0d registers: commits %0d rollbacks %0d status 0x%08h", p, commits,
               rollbacks, status);
      if (rollbacks != refs[p].rollbacks)
        fail($sformatf(
             "pair %0d PAIR_ROLLBACKS %0d, core models saw %0d halts",
             p,
             rollbacks,
             refs[p].rollbacks
             ));
    end
  endtask

  // standard run: configure, run every enabled program to its end, compare memory
  task automatic run_programs();
    load_programs();
    do_reset(5);
    @(posedge clk);
    configure();
    start_cores();
    wait_done();
    check_memory();
    read_counters();
  endtask

  task automatic select_pairs(string prog, int unsigned count);
    for (int p = 0; p < NumPairs; p++) begin
      pair_on[p] = p < count;
      program_of[p] = prog;
    end
  endtask

  // upsets at random points, one outstanding at a time. With all_points set, a run whose
  // programs end before every point is injected and rolled back fails.
  task automatic inject_faults(int unsigned points, bit all_points = 0);
    int unsigned done, rolled_back, worst;
    done = 0;
    rolled_back = 0;
    while (done < points && !programs_done()) begin
      int unsigned p, c, halts;
      longint unsigned now, point;
      p = $urandom_range(NumPairs - 1);
      if (!pair_on[p]) continue;
      c     = 2 * p + $urandom_range(1);
      halts = refs[p].rollbacks;
      now   = ctrl_in[c].retired;
      if (now + 1000 >= traces[p].n) begin
        @(posedge clk);
        continue;
      end
      // past the next epoch end, so no epoch takes three upsets in a row and fences its pair
      point = now + $urandom_range(800, 300);
      fault_kind[c] = fault_kind_e'($urandom_range(4, 1));
      fault_point[c] = point;
      fault_bit[c] = $urandom;
      fault_armed[c] = 1;
      while (fault_armed[c] && ctrl_in[c].retired < traces[p].n) @(posedge clk);
      if (fault_armed[c]) begin
        fault_armed[c] = 0;
        continue;
      end
      done++;
      begin
        longint unsigned start;
        start = cycle;
        while (refs[p].fault_pending && cycle - start < 40000) @(posedge clk);
        if (refs[p].fault_pending) begin
          fail($sformatf(
               "pair %0d: %s flip on core %0d never rolled back", p, fault_kind[c].name(), c));
          dump_ports();
          finish_test();
        end
        if (refs[p].rollbacks > halts) rolled_back++;
      end
      repeat ($urandom_range(200, 20)) @(posedge clk);
    end

    worst = 0;
    for (int p = 0; p < NumPairs; p++)
      if (pair_on[p] && refs[p].restart_max > worst) worst = refs[p].restart_max;
    $display("%0d of %0d upsets injected, %0d rolled back, worst restart %0d cycles", done, points,
             rolled_back, worst);
    if (done == 0) fail("no upset could be injected");
    if (all_points && (done < points || rolled_back < points))
      fail($sformatf(
           "%0d of %0d upsets injected and %0d rolled back before the programs ended",
           done,
           points,
           rolled_back
           ));
  endtask

  task automatic check_fairness();
    longint unsigned last[NumPairs];
    int unsigned windows;
    windows = 0;
    for (int p = 0; p < NumPairs; p++) last[p] = 0;
    repeat (FairWindow) @(posedge clk);
    for (int p = 0; p < NumPairs; p++) last[p] = u_mem.bytes_pair[p];
    forever begin
      longint unsigned got[NumPairs];
      longint unsigned total;
      int unsigned wsum;
      bit running;
      repeat (FairWindow) @(posedge clk);
      running = 1;
      for (int p = 1; p < NumPairs; p++) if (ctrl_in[2*p].retired >= traces[p].n) running = 0;
      if (!running) break;
      total = 0;
      wsum  = 0;
      for (int p = 1; p < NumPairs; p++) begin
        got[p]  = u_mem.bytes_pair[p] - last[p];
        last[p] = u_mem.bytes_pair[p];
        total += got[p];
        wsum += weight_of[p];
      end
      windows++;
      for (int p = 1; p < NumPairs; p++) begin
        real share, expect_share;
        share = (total == 0) ? 0.0 : real'(got[p]) / real'(total);
        expect_share = real'(weight_of[p]) / real'(wsum);
        $display("window %0d pair %0d: %0d bytes, share %.3f, weight share %.3f", windows, p,
                 got[p], share, expect_share);
        if (share < 0.95 * expect_share || share > 1.05 * expect_share)
          fail($sformatf(
               "pair %0d share %.3f outside 5%% of %.3f in window %0d",
               p,
               share,
               expect_share,
               windows
               ));
      end
    end
    if (windows == 0) fail("no full fairness window while all healthy pairs were storing");
  endtask



  `include "checks_ports.svh"
  `include "tests_ras.svh"
  `include "tests_perf.svh"
  `include "tests_core.svh"
  `include "tests_io.svh"
  `include "tests_irq.svh"
  `include "tests_first.svh"
  `include "tests_cover.svh"
  `include "tests_fw.svh"
  `include "tests_rules.svh"
  `include "tests_hang.svh"
  `include "tests_early.svh"
  `include "tests_early_io.svh"
  `include "tests_marker.svh"

  // records of the traced pair at each of its halts
  initial begin
    ras_rec_t record;
    wait (dispatched);
    if (trace_pair >= 0 && trace_pair < NumPairs)
      forever begin
        @(posedge clk iff ctrl_out[2*trace_pair].halt);
        read_record(7 * trace_pair + SrcMismatch, record);
        read_record(7 * trace_pair + SrcTimeout, record);
        @(posedge clk iff !ctrl_out[2*trace_pair].halt);
      end
  end
  `include "tests_soak.svh"
  `include "tests_release.svh"
  `include "tests_sbuf.svh"
  `include "tests_wready.svh"
  `include "tests_head.svh"

  initial begin
    init_env();
    // a real falling edge, so the asynchronous reset acts from any start state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "build/cases";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    void'($urandom(seed));
    for (int p = 0; p < NumPairs; p++) begin
      weight_of[p] = 1;
      line_limit_of[p] = 0;
      skew_max[p] = 0;
      repl_max[p] = 0;
      skew_now[p] = 0;
      repl_now[p] = 0;
      skew_full_waits[p] = 0;
      repl_full_waits[p] = 0;
    end
    measure_drain = 0;
    wait_cycles   = 0;
    busy_cycles   = 0;
    $display("test %s seed %0d, %0d pairs", test_name, seed, NumPairs);

    if (!test_names.exists(test_name)) begin
      fail($sformatf("unknown test %s", test_name));
      finish_test();
    end
    dispatched = 1'b1;
  end

  // each test runs in a process of its own, because Verilator otherwise inlines every test
  // into one function of the main process, whose C++ takes far longer to compile than the
  // rest of the model
  `define EB_TEST(NAME, CALL) \
    initial begin \
      test_names[NAME] = 1'b1; \
      wait (dispatched); \
      if (test_name == NAME) begin \
        CALL; \
        finish_test(); \
      end \
    end

  `EB_TEST("smoke", test_smoke())
  `EB_TEST("all_pairs", test_all_pairs())
  `EB_TEST("sameline", test_sameline())
  `EB_TEST("forward", test_forward())
  `EB_TEST("conflict", test_conflict())
  `EB_TEST("watermark", test_watermark())
  `EB_TEST("skew", test_skew())
  `EB_TEST("backpressure", test_backpressure())
  `EB_TEST("first_cycle", test_first_cycle())
  `EB_TEST("reset_mid", test_reset_mid())
  `EB_TEST("uc1_upset", test_uc1_upset())
  `EB_TEST("uc2_contain", test_uc2_contain())
  `EB_TEST("uc4_drain", test_uc4_drain())
  `EB_TEST("io_mix", test_io_mix())
  `EB_TEST("uc5_escalation", uc5_escalation_test())
  `EB_TEST("ras_corrected", ras_corrected_test())
  `EB_TEST("ras_storm", ras_storm_test())
  `EB_TEST("ras_escalation", ras_escalation_test())
  `EB_TEST("ras_reset_mid", ras_reset_mid_test())
  `EB_TEST("ras_lock", ras_lock_test())
  `EB_TEST("reg_reset", reg_reset_test())
  `EB_TEST("uc2_scatter", uc2_scatter_test())
  `EB_TEST("reclaim", reclaim_test())
  `EB_TEST("mgr_outstanding", mgr_outstanding_test())
  `EB_TEST("rollback_many_reads", test_rollback_many_reads())
  `EB_TEST("commit_mismatch", test_commit_mismatch())
  `EB_TEST("commit_mismatch_drift", test_commit_mismatch_drift())
  `EB_TEST("hang_fence", test_hang_fence())
  `EB_TEST("model_read_after_store", test_model_read_after_store())
  `EB_TEST("model_fwd_flush", test_model_fwd_flush())
  `EB_TEST("model_stale_bank", test_model_stale_bank())
  `EB_TEST("model_marker_alloc", test_model_marker_alloc())
  `EB_TEST("uc3_replay", uc3_replay_test())
  `EB_TEST("io_device_rw", io_device_rw_test())
  `EB_TEST("io_rollback_read", io_rollback_read_test())
  `EB_TEST("io_doorbell_order", io_doorbell_order_test())
  `EB_TEST("io_private_amo_order", io_private_amo_order_test())
  `EB_TEST("io_shared_amo", io_shared_amo_test())
  `EB_TEST("io_lrsc", io_lrsc_test("io_lrsc"))
  `EB_TEST("io_lrsc_shared", io_lrsc_test("io_lrsc_shared"))
  `EB_TEST("io_shared_atomic_full_set", io_shared_atomic_full_set_test())
  `EB_TEST("io_shared_atomic_race", io_shared_atomic_race_test())
  `EB_TEST("io_device_write_release", io_device_write_release_test())
  `EB_TEST("io_firewall", io_firewall_test())
  `EB_TEST("io_mgr_err_read", io_mgr_err_test(0))
  `EB_TEST("io_mgr_err_write", io_mgr_err_test(1))
  `EB_TEST("io_log_ecc_single", io_log_ecc_test(0))
  `EB_TEST("io_log_ecc_double", io_log_ecc_test(1))
  `EB_TEST("io_reset_mid", io_reset_mid_test())
  `EB_TEST("io_dev_wrap", io_dev_wrap_test())
  `EB_TEST("io_lr_read_behind", io_lr_read_behind_test())
  `EB_TEST("io_sc_pairing", io_sc_pairing_test())
  `EB_TEST("irq_all_pairs", irq_all_pairs_test())
  `EB_TEST("irq_restore", irq_restore_test())
  `EB_TEST("irq_front_device", irq_front_device_test())
  `EB_TEST("irq_close_front_ahead", irq_close_front_ahead_test())
  `EB_TEST("irq_fenced", irq_fenced_test())
  `EB_TEST("irq_reset_pending", irq_reset_pending_test())
  `EB_TEST("model_irq_front_close", model_irq_front_close_test())
  `EB_TEST("model_irq_log_epoch_key", model_irq_log_epoch_key_test())
  `EB_TEST("first_ckpt_upset", first_ckpt_upset_test())
  `EB_TEST("first_chk_write_upset", first_chk_write_upset_test())
  `EB_TEST("first_fence", first_fence_test())
  `EB_TEST("first_fence_replays", first_fence_replays_test())
  `EB_TEST("ras_sbuf_copies", ras_sbuf_copies_test())
  `EB_TEST("ras_irq_log_double", ras_irq_log_double_test())
  `EB_TEST("io_mgr_err_fwd", io_mgr_err_fwd_test())
  `EB_TEST("reclaim_bound", reclaim_bound_test())
  `EB_TEST("starve", starve_test())
  `EB_TEST("mgr_hold", mgr_hold_test())
  `EB_TEST("mgr_hold_timeout", mgr_hold_timeout_test())
  `EB_TEST("cover_line_mgr_err", cover_line_mgr_err_test())
  `EB_TEST("cover_drain_firewall", cover_drain_firewall_test())
  `EB_TEST("cover_drain_firewall_held", cover_drain_firewall_held_test())
  `EB_TEST("cover_irq_log_fatal", cover_irq_log_fatal_test())
  `EB_TEST("cover_wfi_close", cover_wfi_close_test())
  `EB_TEST("cover_fence_clear", cover_fence_clear_test())
  `EB_TEST("cover_discard_alloc", cover_discard_alloc_test())
  `EB_TEST("cover_reset_lock", cover_reset_lock_test())
  `EB_TEST("cover_w4", cover_w4_test())
  `EB_TEST("cover_hold_full", cover_hold_full_test())
  `EB_TEST("cover_amo_forms", cover_amo_forms_test())
  `EB_TEST("cover_fault_kind", cover_fault_kind_test())
  `EB_TEST("cover_irq_halt", cover_irq_halt_test())
  `EB_TEST("cover_sbuf_double", cover_sbuf_double_test())
  `EB_TEST("cover_reclaim_close", cover_reclaim_close_test())
  `EB_TEST("cover_read_issue_firewall", cover_read_issue_firewall_test())
  `EB_TEST("cover_discard_atomic", cover_discard_atomic_test())
  `EB_TEST("cover_marker_upset", cover_marker_upset_test())
  `EB_TEST("cover_fence_reads", cover_fence_reads_test())
  `EB_TEST("cover_ckpt_wait", cover_ckpt_wait_test())
  `EB_TEST("fw_read_held", fw_read_held_test())
  `EB_TEST("fw_write_held", fw_write_held_test())
  `EB_TEST("fw_domain_change", fw_domain_change_test())
  `EB_TEST("soak", soak_test())
  `EB_TEST("soak_reset", soak_reset_test())
  `EB_TEST("rules_mgr_order", rules_mgr_order_test())
  `EB_TEST("rules_disable", rules_disable_test())
  `EB_TEST("rules_burst", rules_burst_test())
  `EB_TEST("rules_escalation", rules_escalation_test())
  `EB_TEST("rules_upset_order", rules_upset_order_test())
  `EB_TEST("rules_regs", rules_regs_test())
  `EB_TEST("rules_irq_inputs", rules_irq_inputs_test())
  `EB_TEST("rules_mgr_stall", rules_mgr_stall_test())
  `EB_TEST("rules_quota", rules_quota_test())
  `EB_TEST("rules_budget", rules_budget_test())
  `EB_TEST("rules_fence_drain", rules_fence_drain_test())
  `EB_TEST("rules_fence_clear_running", rules_fence_clear_running_test())
  `EB_TEST("rules_burst_sc", rules_burst_sc_test())
  `EB_TEST("rules_write_lag", rules_write_lag_test())
  `EB_TEST("rules_inject_replace", rules_inject_replace_test())
  `EB_TEST("rules_read_shapes", rules_read_shapes_test())
  `EB_TEST("rules_fw_regions", rules_fw_regions_test())
  `EB_TEST("rules_hang_main", rules_hang_main_test())
  `EB_TEST("rules_hang_main_kinds", rules_hang_main_kinds_test())
  `EB_TEST("rules_early_refuse", rules_early_refuse_test())
  `EB_TEST("rules_early_front", rules_early_front_test())
  `EB_TEST("marker_upset_sweep", marker_upset_sweep_test())
  `EB_TEST("release_read_shapes", release_read_shapes_test())
  `EB_TEST("release_stale_io", release_stale_io_test())
  `EB_TEST("release_irq_ras_order", release_irq_ras_order_test())
  `EB_TEST("release_irq_edge_delivery", release_irq_edge_delivery_test())
  `EB_TEST("release_drain_bound", release_drain_bound_test())
  `EB_TEST("release_store_rate", release_store_rate_test())
  `EB_TEST("release_lookup_rate", release_lookup_rate_test())
  `EB_TEST("sbuf_detect_sweep", sbuf_detect_sweep_test())
  `EB_TEST("sbuf_marker_sweep", sbuf_marker_sweep_test())
  `EB_TEST("sbuf_pool_race", sbuf_pool_race_test())
  `EB_TEST("sbuf_fwd_alloc", sbuf_fwd_alloc_test())
  `EB_TEST("sbuf_atomic_drain", sbuf_atomic_drain_test())
  `EB_TEST("sbuf_tag_ecc", sbuf_tag_ecc_test())
  `EB_TEST("sbuf_tag_writeback", sbuf_tag_writeback_test())
  `EB_TEST("wready_gather_atomic", wready_gather_atomic_test())
  `EB_TEST("wready_limit", wready_limit_test())
  `EB_TEST("wready_halt_drop", wready_halt_drop_test())
  `EB_TEST("wready_held_first", wready_held_first_test())
  `EB_TEST("wready_checker_rate", wready_checker_rate_test())
  `EB_TEST("wready_detect_sweep", wready_detect_sweep_test())

  `undef EB_TEST

endmodule
