localparam logic [ApbAddrW-1:0] RegIrqRoute = 16'h800;
localparam logic [ApbAddrW-1:0] RegRasCtrl = 16'hC00 + 16'h3C0;
localparam int unsigned OffHeadroom = 16'h18;

int unsigned     irq_pair_of     [ NumIrqs];
longint signed   irq_expect_count[ NumIrqs];
bit              irq_disturbed   [ NumIrqs];
longint unsigned irq_due         [NumPairs];
bit              irq_due_valid   [NumPairs];
bit              irq_main_seen   [NumPairs];
bit              irq_main_inside [NumPairs];
bit              irq_chk_seen    [NumPairs];
bit              irq_chk_inside  [NumPairs];

// count and limit of each core in the cycle its count last moved
longint unsigned irq_reach_count [NumCores];
longint unsigned irq_reach_limit [NumCores];
bit              irq_at_restore  [NumPairs];
bit              irq_halt_prev   [NumPairs];
bit              irq_watch;
int unsigned     irq_upset_ids   [$];
bit              irq_fenced_pair [NumPairs];

// a restart with no restore words goes on from count 0
bit              irq_restore_seen[NumPairs];

initial begin
  irq_watch = 0;
  for (int i = 0; i < NumIrqs; i++) begin
    irq_expect_count[i] = -1;
    irq_disturbed[i] = 0;
  end
  for (int p = 0; p < NumPairs; p++) irq_fenced_pair[p] = 0;
end

// deliveries: both cores in one cycle with one id and count, counts checked by the model;
// a restart owes the logged delivery that its checkpoint has not taken
for (genvar p = 0; p < NumPairs; p++) begin : g_irq_watch
  always @(posedge clk) begin
    if (!rst_n) begin
      io_restore_word[p] = 0;
      irq_due_valid[p]   = 0;
      irq_restore_seen[p] = 0;
    end else if (irq_watch && refs[p] != null && refs[p].irq != null) begin
      if (ctrl_out[2*p].irq_valid != ctrl_out[2*p+1].irq_valid ||
          (ctrl_out[2*p].irq_valid && (ctrl_out[2*p].irq_id != ctrl_out[2*p+1].irq_id ||
                                      ctrl_out[2*p].irq_count != ctrl_out[2*p+1].irq_count)))
        fail($sformatf(
             "pair %0d interrupt delivery differs between the cores (valid %0b/%0b id %0d/%0d count %0d/%0d)",
             p,
             ctrl_out[2*p].irq_valid,
             ctrl_out[2*p+1].irq_valid,
             ctrl_out[2*p].irq_id,
             ctrl_out[2*p+1].irq_id,
             ctrl_out[2*p].irq_count,
             ctrl_out[2*p+1].irq_count
             ));
      // restored count from the restore stream, owed deliveries at restart
      if (ctrl_out[2*p].halt && !ctrl_out[2*p].restore_valid && io_restore_word[p] >= CkptWords)
        io_restore_word[p] = 0;
      if (ctrl_out[2*p].restore_valid) begin
        irq_restore_seen[p] = 1;
        if (io_restore_word[p] == CkptCountWord) io_restored[p] = ctrl_out[2*p].restore_data;
        io_restore_word[p]++;
      end
      if (ctrl_out[2*p].restart) begin
        if (!irq_restore_seen[p]) io_restored[p] = 0;
        irq_restore_seen[p] = 0;
        io_restore_word[p] = 0;
        irq_due_valid[p]   = 0;
        foreach (irq_pair_of[i])
        if (irq_pair_of[i] == p && refs[p].irq.pending.exists(i)) irq_disturbed[i] = 1;
        refs[p].irq.restart(io_restored[p]);
      end

      if (ctrl_in[2*p].marker) begin
        refs[p].irq.boundary(ctrl_in[2*p].retired);
        if (io_trace)
          $display("[%0d] pair %0d main marker at %0d", cycle, p, ctrl_in[2*p].retired);
      end
      if (ctrl_out[2*p].irq_valid) begin
        if (irq_fenced_pair[p]) fail($sformatf("interrupt delivered to fenced pair %0d", p));
        // a delivery decided in the cycle before a halt comes in its first cycle
        if (ctrl_out[2*p].halt && !ctrl_out[2*p].restart && irq_halt_prev[p])
          fail($sformatf("pair %0d interrupt %0d delivered while halted", p, ctrl_out[2*p].irq_id
               ));
        // in a restart cycle the cores still report their count from before the halt
        if (ctrl_out[2*p].restart)
          refs[p].irq.delivered(int'(ctrl_out[2*p].irq_id), ctrl_out[2*p].irq_count,
                                io_restored[p], io_restored[p]);
        else
          refs[p].irq.delivered(int'(ctrl_out[2*p].irq_id), ctrl_out[2*p].irq_count,
                                ctrl_in[2*p].retired, ctrl_in[2*p+1].retired);
        irq_due[p] = ctrl_out[2*p].irq_count;
        irq_due_valid[p] = 1;
        irq_at_restore[p] = ctrl_out[2*p].restart && ctrl_out[2*p].irq_count == io_restored[p];
        irq_main_seen[p] = 0;
        irq_chk_seen[p] = 0;
      end
      if (ctrl_out[2*p].restart) refs[p].irq.restart_done();

      for (int k = 2 * p; k < 2 * p + 2; k++) begin
        if (ctrl_in[k].retired != irq_reach_count[k]) begin
          irq_reach_count[k] = ctrl_in[k].retired;
          irq_reach_limit[k] = ctrl_out[k].limit;
        end
      end

      // both cores take a delivered interrupt on the same side of the boundary (K10, Q6). A core
      // that already stood at the count when the delivery came is judged by its limit in the
      // cycle it got there, because its marker may have raised the limit since. In a restart
      // cycle the cores still report their counts from before the halt.
      if (irq_due_valid[p] && !ctrl_out[2*p].halt && !ctrl_out[2*p].restart) begin
        if (!irq_main_seen[p] && ctrl_in[2*p].retired >= irq_due[p]) begin
          irq_main_seen[p]   = 1;
          irq_main_inside[p] = (ctrl_in[2*p].retired == irq_due[p]) ?
              irq_reach_limit[2*p] > irq_due[p] : ctrl_out[2*p].limit > irq_due[p];
          if (io_trace)
            $display(
                "[%0d] pair %0d main core at %0d for the interrupt at %0d, limit %0d",
                cycle,
                p,
                ctrl_in[2*p].retired,
                irq_due[p],
                ctrl_out[2*p].limit
            );
          // a redelivery at the restored count opens the next epoch, so the restored
          // checkpoint still lacks it after a further rollback
          if (irq_main_inside[p] && !irq_at_restore[p]) refs[p].irq.took_inside(irq_due[p]);
        end
        if (!irq_chk_seen[p] && ctrl_in[2*p+1].retired >= irq_due[p]) begin
          irq_chk_seen[p]   = 1;
          irq_chk_inside[p] = (ctrl_in[2*p+1].retired == irq_due[p]) ?
              irq_reach_limit[2*p+1] > irq_due[p] : ctrl_out[2*p+1].limit > irq_due[p];
          if (io_trace)
            $display(
                "[%0d] pair %0d checker at %0d for the interrupt at %0d, limit %0d",
                cycle,
                p,
                ctrl_in[2*p+1].retired,
                irq_due[p],
                ctrl_out[2*p+1].limit
            );
        end
        if (irq_main_seen[p] && irq_chk_seen[p]) begin
          if (irq_main_inside[p] != irq_chk_inside[p])
            fail($sformatf(
                 "pair %0d interrupt at count %0d: main core's limit %s it, checker's limit %s it",
                 p,
                 irq_due[p],
                 irq_main_inside[p] ? "above" : "at",
                 irq_chk_inside[p] ? "above" : "at"
                 ));
          irq_due_valid[p] = 0;
        end
      end
    end
  end
end

always @(posedge clk) for (int p = 0; p < NumPairs; p++) irq_halt_prev[p] <= ctrl_out[2*p].halt;

task automatic irq_prepare();
  for (int i = 0; i < NumIrqs; i++) begin
    irq_pair_of[i] = NumPairs;
    irq_expect_count[i] = -1;
    irq_disturbed[i] = 0;
  end
  irq <= '0;
  irq_watch = 1;
endtask

// input i goes to pair i mod the pair count
task automatic irq_configure_all();
  for (int i = 0; i < NumIrqs; i++) begin
    irq_pair_of[i] = i % NumPairs;
    u_apb.write(RegIrqRoute + ApbAddrW'(4 * i), 32'h1 | (32'(i % NumPairs) << 8));
  end
endtask

// a rising edge held for two cycles
task automatic irq_raise(int unsigned id);
  int unsigned p;
  p = irq_pair_of[id];
  if (p < NumPairs && pair_on[p] && refs[p].irq != null) refs[p].irq.raised(id);
  else fail($sformatf("input %0d is routed to pair %0d, which runs no program", id, p));
  irq[id] <= 1'b1;
  repeat (2) @(posedge clk);
  irq[id] <= 1'b0;
  @(posedge clk);
endtask

// an edge eight counts before the k-th device read of a pair: the margin close lands past
// the read, so the boundary is the front close of the read and the delivery comes one count
// later (Q2), whatever the timing
task automatic irq_before_device_read(int unsigned p, int unsigned k, int unsigned id);
  longint signed index;
  index = io_nth_device_read(p, k);
  if (index < 8) begin
    fail($sformatf("pair %0d has no device read %0d past count 8", p, k));
    return;
  end
  while (ctrl_in[2*p].retired + 8 < io_count(p, index) && !programs_done()) @(posedge clk);
  if (ctrl_in[2*p].retired >= io_count(p, index)) begin
    $display("pair %0d passed device read %0d before the edge, no expectation", p, k);
    irq_raise(id);
    return;
  end
  irq_expect_count[id] = io_count(p, index) + 1;
  irq_raise(id);
endtask

// with upset_after, the main core's checkpoint of the epoch that holds each delivery is
// flipped, so the pair rolls back to the boundary in front of it and the restart must deliver
// the logged interrupt again at its count
task automatic irq_at_device_reads(int unsigned per_pair, bit upset_after = 0);
  for (int p = 0; p < NumPairs; p++) begin
    if (!pair_on[p]) continue;
    fork
      automatic int unsigned pp = p;
      for (int k = 0; k < per_pair; k++) begin
        int unsigned id;
        int unsigned seen;
        longint unsigned start;
        id = pp + NumPairs * k;
        seen = refs[pp].irq.log_count.size();
        irq_before_device_read(pp, 4 + 6 * k, id);
        if (!upset_after) continue;
        start = cycle;
        while (refs[pp].irq.log_count.size() == seen && cycle - start < 20000) @(posedge clk);
        if (refs[pp].irq.log_count.size() == seen) continue;
        // an upset still in flight would move the flip past this epoch, so none is placed then
        if (fault_armed[2*pp] || refs[pp].fault_pending) continue;
        fault_kind[2*pp] = FaultCkpt;
        fault_point[2*pp] = refs[pp].irq.log_count[seen] + 1;
        fault_bit[2*pp] = 3 + k;
        fault_armed[2*pp] = 1;

        // the random upsets may take this core over before the flip lands, then it is not counted
        while (fault_armed[2*pp] && !programs_done()) @(posedge clk);
        if (fault_kind[2*pp] == FaultCkpt && fault_point[2*pp] == refs[pp].irq.log_count[seen] + 1)
          irq_upset_ids.push_back(id);
      end
    join_none
  end
  wait fork;
endtask

// every delivery checked by the model, and the edges with a count the rules fix
task automatic irq_finish(bit expect_all);
  for (int p = 0; p < NumPairs; p++) begin
    if (!pair_on[p] || refs[p].irq == null) continue;
    refs[p].irq.final_check(expect_all && !irq_fenced_pair[p]);
    foreach (refs[p].irq.log_id[k]) begin
      int unsigned id;
      id = refs[p].irq.log_id[k];
      if (irq_expect_count[id] >= 0 && !irq_disturbed[id] &&
          refs[p].irq.log_count[k] != irq_expect_count[id])
        fail($sformatf(
             "pair %0d interrupt %0d first delivered at count %0d, the rules give %0d",
             p,
             id,
             refs[p].irq.log_count[k],
             irq_expect_count[id]
             ));
    end
  end
endtask

// use case 3 with interrupts. The edges come eight counts before chosen device reads, so
// the rules fix the delivery count at the read's count plus one (Q2), and the run with
// upsets must give the counts of the fault-free run for every edge that no rollback
// overtook; a delivery that a rollback discards must come again at the same count (Q4)
task automatic uc3_replay_test();
  int unsigned points;
  longint unsigned clean[NumIrqs];
  bit clean_valid[NumIrqs];
  for (int i = 0; i < NumIrqs; i++) clean_valid[i] = 0;
  if (!$value$plusargs("points=%d", points)) points = 12;
  for (int run = 0; run < 2; run++) begin
    stop_cores();
    for (int c = 0; c < NumCores; c++) fault_armed[c] = 0;
    select_pairs("io_dev", NumPairs);
    if (NumPairs > 1) program_of[1] = "io_doorbell";
    if (NumPairs > 2) program_of[2] = "irq_traffic";
    for (int p = 0; p < NumPairs; p++) budget[p] = 256;
    mgr_lat_max = 12;
    io_prepare();
    if (!$test$plusargs("max_cycles=")) max_cycles = 800000;
    irq_prepare();
    io_start();
    irq_configure_all();
    $display("[%0d] %s run", cycle, run == 0 ? "fault-free" : "upset");
    fork
      if (run == 1) io_upsets(points);
      irq_at_device_reads(3, run == 1);
    join
    io_finish();
    irq_finish(1);
    for (int p = 0; p < NumPairs; p++) begin
      int unsigned upsets;
      if (!pair_on[p]) continue;
      upsets = 0;
      foreach (irq_upset_ids[k]) if (irq_upset_ids[k] % NumPairs == p) upsets++;
      if (refs[p].irq.redeliveries < upsets)
        fail($sformatf(
             "pair %0d: %0d interrupts delivered again after %0d upsets placed behind deliveries",
             p,
             refs[p].irq.redeliveries,
             upsets
             ));
      foreach (refs[p].irq.log_id[k]) begin
        int unsigned id;
        id = refs[p].irq.log_id[k];
        if (run == 0) begin
          clean[id] = refs[p].irq.log_count[k];
          clean_valid[id] = 1;
        end else if (clean_valid[id] && !irq_disturbed[id] &&
                     clean[id] != refs[p].irq.log_count[k]) begin
          fail($sformatf(
               "interrupt %0d taken at count %0d with upsets, %0d in the fault-free run",
               id,
               refs[p].irq.log_count[k],
               clean[id]
               ));
        end
      end
    end
  end
endtask

// interrupts on every pair in the same cycle, several times. The edges of one cycle are
// written to irq at once, because Verilator kept only the last of several non-blocking writes
// to bits of irq made in a loop, so only the last pair saw its edge.
task automatic irq_all_pairs_test();
  select_pairs("irq_traffic", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 512;
  io_prepare();
  irq_prepare();
  io_start();
  irq_configure_all();
  for (int round = 0; round < 4; round++) begin
    logic [NumIrqs-1:0] edges;
    repeat (1500 + 500 * round) @(posedge clk);
    edges = '0;
    for (int p = 0; p < NumPairs; p++) begin
      refs[p].irq.raised(NumPairs * round + p);
      edges[NumPairs*round+p] = 1'b1;
    end
    irq <= irq | edges;
    repeat (2) @(posedge clk);
    irq <= '0;
  end
  io_finish();
  irq_finish(1);
  for (int p = 0; p < NumPairs; p++)
    if (refs[p].irq.log_count.size() != 4)
      fail($sformatf(
           "pair %0d took %0d first deliveries, 4 edges were raised",
           p,
           refs[p].irq.log_count.size()
           ));
endtask

// an interrupt raised while the pair restores its checkpoint stays pending to the next
// boundary (Q5)
task automatic irq_restore_test();
  select_pairs("irq_traffic", 1);
  budget[0] = 512;
  io_prepare();
  irq_prepare();
  io_start();
  irq_configure_all();
  fault_kind[1]  = FaultData;
  fault_point[1] = 900;
  fault_bit[1]   = 6;
  fault_armed[1] = 1;
  while (!ctrl_out[0].restore_valid && cycle < max_cycles) @(posedge clk);
  repeat (20) @(posedge clk);
  if (!ctrl_out[0].restore_valid) fail("restore ended before the edge could be raised");
  irq_raise(0);
  io_finish();
  irq_finish(1);
  if (refs[0].irq.log_count.size() != 1)
    fail($sformatf(
         "%0d deliveries of the interrupt raised during the restore", refs[0].irq.log_count.size()
         ));
endtask

// an interrupt due at a boundary closed in front of a presented device read comes one count
// later, and the read issues once
task automatic irq_front_device_test();
  select_pairs("io_dev", 1);
  budget[0] = 1024;
  io_prepare();
  irq_prepare();
  io_start();
  irq_configure_all();
  for (int k = 0; k < 4; k++) irq_before_device_read(0, 2 + 8 * k, NumPairs * k);
  io_finish();
  irq_finish(1);
endtask

// each round of io_loop has a device read with a load close behind it. A short budget for the
// epoch that one read opens puts a budget end before the next read, and the budget is raised
// again for the epoch after it. The next read's close in front then waits for the commit of
// the budget end's epoch, and both cores present the load behind their read meanwhile. An edge
// raised while the main core stands at that read must not be delivered one count after it, and
// waits for a later boundary
task automatic irq_close_front_ahead_test();
  int unsigned behind;
  select_pairs("io_loop", 1);
  dev_regions = 1;
  budget[0] = 1024;
  irq_prepare();
  load_programs();
  refs[0].irq = new(refs[0]);
  do_reset(5);
  @(posedge clk);
  configure();
  irq_configure_all();
  start_cores();
  behind = 0;
  for (int k = 0; k < 8 && behind < 3 && !programs_done(); k++) begin
    longint signed first;
    longint signed index;
    longint unsigned at;
    int unsigned loads;
    first = io_nth_device_read(0, 4 + 6 * k);
    index = io_nth_device_read(0, 5 + 6 * k);
    if (first < 0 || index < 0) break;
    while (ctrl_in[0].retired + 4 < io_count(0, first) && !programs_done()) @(posedge clk);
    u_apb.write(pair_reg(0, OffBudget), 32'd10);
    while (ctrl_in[0].retired < io_count(0, first) && !programs_done()) @(posedge clk);
    u_apb.write(pair_reg(0, OffBudget), 32'd1024);
    while (ctrl_in[0].retired < io_count(0, index) && !programs_done()) @(posedge clk);
    at = io_count(0, index);
    if (ctrl_in[0].retired != at || ctrl_out[0].limit == at) begin
      $display("[%0d] device read at %0d: main core at %0d, limit %0d, previous read at %0d",
               cycle, at, ctrl_in[0].retired, ctrl_out[0].limit, io_count(0, first));
      continue;
    end

    // loads of the main core taken while its read waits for the close in front
    loads = 0;
    fork
      irq_raise(NumPairs * k);
      while (ctrl_out[0].limit != at && ctrl_in[0].retired == at) begin
        if (core_req[0].ar_valid && core_rsp[0].ar_ready && !is_device(core_req[0].ar.addr))
          loads++;
        @(posedge clk);
      end
    join
    $display("[%0d] device read at %0d: %0d loads of the main core taken before the close", cycle,
             at, loads);
    if (ctrl_out[0].limit == at && loads > 0) behind++;
  end
  wait_done();
  io_expect_handler_log();
  check_memory();
  read_counters();
  irq_finish(1);
  if (refs[0].rollbacks != 0)
    fail($sformatf("fault-free run rolled back %0d times", refs[0].rollbacks));
  if (behind == 0) fail("stimulus: no close in front met a load presented behind the device read");
endtask

// the drain frees the lines of the filled set one at a time after a delivery at due, until the
// main core has retired the refused store in front of it, and the manager's AW is then held
// until the handler store at due has closed its epoch in front or the main core has passed it.
// Two lines freed together would let the handler store take the second one.
task automatic irq_drain_singly(longint unsigned due);
  longint unsigned start;
  start = cycle;
  mgr_hold_aw = 1;
  while (ctrl_in[0].retired < due && cycle - start < 3000 && !programs_done()) begin
    longint unsigned opened;

    // the AW ready of the memory model follows the hold a cycle later
    mgr_hold_aw = 0;
    opened = cycle;
    do @(negedge clk);
    while (!(mgr_req.aw_valid && mgr_rsp.aw_ready) && ctrl_in[0].retired < due &&
           cycle - opened < 200);
    mgr_hold_aw = 1;

    opened = cycle;
    while (ctrl_in[0].retired < due && cycle - opened < 60) @(posedge clk);
  end

  start = cycle;
  while (ctrl_out[0].limit != due && ctrl_in[0].retired <= due && cycle - start < 1000 &&
         !programs_done())
    @(posedge clk);
  @(negedge clk);
  mgr_hold_aw = 0;
endtask

// close in front at the count of a delivered interrupt (Q6). The program fills one set with
// its own lines, so stores are refused and close their epoch in front, and the handler log's
// line lies in that set too. Each edge is delivered one count after such a front close (Q2);
// the checker is then held at the boundary while the main core takes the interrupt inside its
// epoch and presents the handler store, which a full set refuses, closing in front at the
// delivered count. That close must wait until the checker has taken the interrupt as well.
// The drain is let through one line at a time after each delivery, so that the store in front
// gets a line and the handler store behind it finds the set full. Edges are raised until one
// delivery meets this order, at most eight
task automatic model_irq_front_close_test();
  int unsigned hits;
  select_pairs("io_setfill", 1);
  budget[0] = 4096;
  io_prepare();
  irq_prepare();
  stall_len = 400;
  io_start();
  irq_configure_all();
  hits = 0;
  for (int k = 0; k < 8 && hits == 0 && !programs_done(); k++) begin
    int unsigned seen;
    longint unsigned due;
    seen = refs[0].irq.log_count.size();
    repeat (300) @(posedge clk);
    irq_raise(NumPairs * k);
    while (refs[0].irq.log_count.size() == seen && !programs_done()) @(posedge clk);
    if (refs[0].irq.log_count.size() == seen) break;
    due = refs[0].irq.log_count[seen];
    if (due > 0) stall_at[1].push_back(due - 1);
    irq_drain_singly(due);
    while (ctrl_in[1].retired < due + 1 && !programs_done()) @(posedge clk);
    repeat (20) @(posedge clk);
    if (refs[0].irq.taken_inside.exists(due) && refs[0].irq.boundaries.exists(due)) hits++;
    $display("[%0d] interrupt %0d at %0d: main took it %s, %s boundary there", cycle,
             NumPairs * k, due, refs[0].irq.taken_inside.exists(due
             ) ? "inside" : "at the boundary", refs[0].irq.boundaries.exists(due) ? "a" : "no");
  end
  io_finish();
  irq_finish(1);
  if (refs[0].rollbacks != 0)
    fail($sformatf("fault-free run rolled back %0d times", refs[0].rollbacks));
  if (hits == 0) fail("stimulus: no delivery was followed by a close in front at its count");
endtask

// the replay closes the epochs between the restored count and the logged delivery many times,
// so the log must be keyed by count: the interrupt logged before the rollback is delivered
// again at its count
task automatic model_irq_log_epoch_key_test();
  longint unsigned logged;
  longint unsigned restored;
  int unsigned markers_before;
  logic [31:0] limit_value;
  select_pairs("basic", 1);
  budget[0] = 500;
  io_prepare();
  irq_prepare();
  io_start();
  irq_configure_all();

  // the delivery at the 1,500 boundary, then a checkpoint flip of the epoch ending there
  fault_kind[1]  = FaultCkpt;
  fault_point[1] = 1400;
  fault_bit[1]   = 9;
  fault_armed[1] = 1;
  while (ctrl_in[0].retired < 1486) @(posedge clk);
  irq_raise(0);
  while (!ctrl_out[0].halt && cycle < max_cycles) @(posedge clk);
  if (refs[0].irq.log_count.size() == 0) begin
    fail("stimulus: the interrupt was not delivered before the rollback");
    return;
  end
  logged = refs[0].irq.log_count[0];
  while (!ctrl_out[0].restart && cycle < max_cycles) @(posedge clk);
  restored = io_restored[0];
  $display("[%0d] delivered at %0d, restored to %0d", cycle, logged, restored);
  if (restored >= logged) fail("stimulus: the rollback did not go back past the delivery");

  // watermark closes through the replay until shortly before the logged count
  markers_before = refs[0].markers;
  u_apb.read(pair_reg(0, OffLineLimit), limit_value);
  u_apb.write(pair_reg(0, OffLineLimit), 32'h0);
  u_apb.write(pair_reg(0, OffHeadroom), 32'd128);
  while (ctrl_in[0].retired + 40 < logged && cycle < max_cycles) @(posedge clk);
  u_apb.write(pair_reg(0, OffHeadroom), 32'd24);
  u_apb.write(pair_reg(0, OffLineLimit), limit_value);
  if (refs[0].markers - markers_before < 3)
    fail($sformatf(
         "stimulus: the replay closed %0d epochs before count %0d, at least 3 are needed",
         refs[0].markers - markers_before,
         logged
         ));
  io_finish();
  irq_finish(1);
  if (refs[0].irq.redeliveries == 0) fail("the logged interrupt was never delivered again");
endtask

// a fenced pair gets no interrupt, and the other pairs get theirs
task automatic irq_fenced_test();
  select_pairs("irq_traffic", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 512;
  fault_kind[0]  = FaultCkpt;
  fault_point[0] = 1;
  fault_bit[0]   = 5;
  fault_every[0] = 1;
  io_prepare();
  irq_prepare();
  io_start();
  irq_configure_all();
  begin
    logic [31:0] status;
    status = '0;
    while (!status[1] && cycle < max_cycles) begin
      repeat (100) @(posedge clk);
      u_apb.read(pair_reg(0, OffStatus), status);
    end
  end
  irq_fenced_pair[0] = 1;
  for (int round = 0; round < 3; round++) begin
    logic [NumIrqs-1:0] edges;
    edges = '0;
    for (int p = 0; p < NumPairs; p++) begin
      refs[p].irq.raised(NumPairs * round + p);
      edges[NumPairs*round+p] = 1'b1;
    end
    irq <= irq | edges;
    repeat (2) @(posedge clk);
    irq <= '0;
    repeat (1000) @(posedge clk);
  end
  pair_on[0] = 0;
  wait_done();
  pair_on[0] = 1;
  io_expect_handler_log();
  for (int p = 1; p < NumPairs; p++) begin
    void'(refs[p].compare_image(memory));
    void'(refs[p].check_irq_log(memory));
    devices.check_done(p);
  end
  irq_finish(1);
  begin
    logic [31:0] status;
    u_apb.read(pair_reg(0, OffStatus), status);
    if (!status[1]) fail($sformatf("pair 0 not fenced, status 0x%08h", status));
  end
endtask

// reset with interrupts pending, then an input raised in the first cycle after the release
// and held through configuration: reset clears the routing and the pending interrupts, so
// neither the old edges nor the held input is delivered, and an edge after configuration is
// delivered once
task automatic irq_reset_pending_test();
  select_pairs("irq_traffic", NumPairs);
  for (int p = 0; p < NumPairs; p++) budget[p] = 4096;
  io_prepare();
  irq_prepare();
  io_start();
  irq_configure_all();
  repeat (800) @(posedge clk);
  begin
    logic [NumIrqs-1:0] edges;
    edges = '0;
    for (int p = 0; p < NumPairs; p++) begin
      refs[p].irq.raised(p);
      edges[p] = 1'b1;
    end
    irq <= irq | edges;
  end
  @(posedge clk);
  irq <= '0;
  stop_cores();
  rst_n <= 1'b0;
  repeat (4) @(posedge clk);
  rst_n <= 1'b1;

  // the release takes effect at the second edge, the first open cycle follows it
  @(posedge clk);
  @(posedge clk);
  irq[NumPairs] <= 1'b1;
  for (int p = 0; p < NumPairs; p++) if (pair_on[p]) refs[p].reset();
  reload_memory();
  devices = new();
  configure();
  io_configure();
  irq_configure_all();
  start_cores();

  // the input stays high once enabled, a level is never an edge
  repeat (2000) @(posedge clk);
  irq[NumPairs] <= 1'b0;
  repeat (1000) @(posedge clk);
  irq_raise(NumPairs + 1);
  io_finish();
  irq_finish(1);
  for (int p = 0; p < NumPairs; p++) begin
    int unsigned want;
    want = (p == (NumPairs + 1) % NumPairs) ? 1 : 0;
    if (refs[p].irq.log_count.size() != want)
      fail($sformatf(
           "pair %0d got %0d deliveries after reset, expected %0d",
           p,
           refs[p].irq.log_count.size(),
           want
           ));
  end
endtask
