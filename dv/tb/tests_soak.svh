// mixed random soak: every pair runs its own program while upsets, forced mismatches,
// checker stalls, manager latency and backpressure and interrupt edges come at random

localparam int unsigned SoakNmiDelay = 2000;

bit soak_stop;
bit soak_apb_busy;
bit soak_forcing;
int unsigned soak_upsets_claimed;
int unsigned soak_forced_claimed;
bit soak_faults_ok[NumPairs];
int unsigned soak_upsets_done;
int unsigned soak_upset_kinds[5];
int unsigned soak_forced_done;
int unsigned soak_irqs_raised;
int unsigned soak_records;
longint unsigned soak_checker_max[NumPairs];

bit soak_on = 0;
bit soak_expect_halt[NumPairs];
bit soak_halt_q[NumPairs];
int soak_trace_pair = -1;

// runs beside the test rather than as an always block, so the processes of the other tests
// keep their random streams
task automatic soak_monitor();
  forever begin
    @(posedge clk);
    for (int p = 0; p < NumPairs; p++) begin
      // a rollback that no placed upset or forced mismatch explains
      if (soak_on && rst_n && ctrl_out[2*p].halt && !soak_halt_q[p] && !refs[p].fault_pending &&
          !soak_expect_halt[p])
        fail($sformatf(
             "pair %0d halted at main count %0d with no upset or forced mismatch placed",
             p,
             ctrl_in[2*p].retired
             ));
      soak_halt_q[p] = rst_n && ctrl_out[2*p].halt;

      // the highest count of the checker tells how many of its stalls were taken
      if (rst_n && ctrl_in[2*p+1].retired > soak_checker_max[p])
        soak_checker_max[p] = ctrl_in[2*p+1].retired;
    end

    // requests and answers of one pair's cores (+soak_trace=PAIR)
    if (rst_n && soak_trace_pair >= 0 && soak_trace_pair < NumPairs) begin
      for (int c = 2 * soak_trace_pair; c < 2 * soak_trace_pair + 2; c++) begin
        if (core_req[c].ar_valid && core_rsp[c].ar_ready)
          $display(
              "[%0d] core %0d AR id %0d 0x%0h len %0d lock %0b at count %0d limit %0d",
              cycle,
              c,
              core_req[c].ar.id,
              core_req[c].ar.addr,
              core_req[c].ar.len,
              core_req[c].ar.lock,
              ctrl_in[c].retired,
              ctrl_out[c].limit
          );
        if (core_req[c].aw_valid && core_rsp[c].aw_ready)
          $display(
              "[%0d] core %0d AW id %0d 0x%0h size %0d user %0d lock %0b at count %0d limit %0d",
              cycle,
              c,
              core_req[c].aw.id,
              core_req[c].aw.addr,
              core_req[c].aw.size,
              core_req[c].aw.user,
              core_req[c].aw.lock,
              ctrl_in[c].retired,
              ctrl_out[c].limit
          );
        if (core_rsp[c].r_valid && core_req[c].r_ready)
          $display(
              "[%0d] core %0d R id %0d %s last %0b data 0x%032h",
              cycle,
              c,
              core_rsp[c].r.id,
              core_rsp[c].r.resp.name(),
              core_rsp[c].r.last,
              core_rsp[c].r.data
          );
        if (core_rsp[c].b_valid && core_req[c].b_ready)
          $display(
              "[%0d] core %0d B id %0d %s", cycle, c, core_rsp[c].b.id, core_rsp[c].b.resp.name()
          );
        if (ctrl_in[c].marker)
          $display("[%0d] core %0d marker at %0d", cycle, c, ctrl_in[c].retired);
        if (ctrl_out[c].irq_valid)
          $display(
              "[%0d] core %0d interrupt %0d for count %0d",
              cycle,
              c,
              ctrl_out[c].irq_id,
              ctrl_out[c].irq_count
          );
      end
    end
  end
endtask

function automatic string soak_program(int unsigned kind, int unsigned pick);
  case (kind)
    0:
    case (pick % 4)
      0: return "stream";
      1: return "conflict";
      2: return "sameline";
      default: return "basic";
    endcase
    1:
    case (pick % 3)
      0: return "io_dev";
      1: return "io_doorbell";
      default: return "irq_traffic";
    endcase
    2:
    case (pick % 3)
      0: return "io_mix";
      1: return "io_amo";
      default: return "io_lrsc";
    endcase
    default:
    case (pick % 3)
      0: return "io_amo_shared";
      1: return "io_lrsc_shared";
      default: return "io_race";
    endcase
  endcase
endfunction

// a private store-conditional fails on a replay that starts between it and its
// load-reserved, which a trace-driven core cannot follow, so such pairs are never rolled back
function automatic bit soak_has_private_lrsc(int unsigned p);
  for (int unsigned i = 0; i < traces[p].n; i++)
  if (traces[p].recs[i].kind inside {KindLr, KindSc} && !is_shared(traces[p].recs[i].addr))
    return 1;
  return 0;
endfunction

function automatic bit soak_has_kind(int unsigned p, rec_kind_e kind, bit shared);
  for (int unsigned i = 0; i < traces[p].n; i++)
  if (traces[p].recs[i].kind == kind && is_shared(traces[p].recs[i].addr) == shared) return 1;
  return 0;
endfunction

// trace index of the first store at or after a position, or -1
function automatic longint signed soak_store_from(int unsigned p, longint unsigned from);
  for (longint unsigned i = from; i < traces[p].n; i++)
  if (traces[p].recs[i].kind == KindStore) return longint'(i);
  return -1;
endfunction

// the fault workers of the pairs share the register port
task automatic soak_apb_take();
  while (soak_apb_busy) @(posedge clk);
  soak_apb_busy = 1;
endtask

task automatic soak_apb_give();
  soak_apb_busy = 0;
endtask

task automatic soak_wait(int unsigned cycles);
  repeat (cycles) begin
    if (soak_stop) return;
    @(posedge clk);
  end
endtask

task automatic soak_setup();
  int unsigned rotate;
  void'($value$plusargs("soak_trace=%d", soak_trace_pair));
  rotate = seed % 4;
  for (int p = 0; p < NumPairs; p++) begin
    pair_on[p] = 1;
    program_of[p] = soak_program((p + rotate) % 4, seed - 1);
    void'($value$plusargs("prog=%s", program_of[p]));
  end

  // manager, core and epoch knobs
  bp_pct = $urandom_range(35, 0);
  mgr_lat_max = $urandom_range(60, 4);
  ckpt_gap_pct = $urandom_range(30, 0);
  merge_stores = $urandom_range(1);
  if ($urandom_range(1)) use_l1();
  stall_len = $urandom_range(2000, 100);

  // a knob can be fixed to reproduce a failure in a smaller run
  void'($value$plusargs("bp=%d", bp_pct));
  void'($value$plusargs("latency=%d", mgr_lat_max));
  void'($value$plusargs("stall=%d", stall_len));
  if ($test$plusargs("l1")) use_l1();
  if ($test$plusargs("no_l1")) begin
    l1_on = 0;
    read_slots = LoadSlots;
    lookahead = Lookahead;
  end
  for (int p = 0; p < NumPairs; p++) begin
    budget[p] = 64 << $urandom_range(4);
    weight_of[p] = $urandom_range(4, 1);
  end

  io_prepare();
  irq_prepare();
  if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 600000;

  for (int p = 0; p < NumPairs; p++) begin
    soak_faults_ok[p] = !soak_has_private_lrsc(p);
    $display("pair %0d runs %s (%0d instructions), budget %0d, weight %0d%s", p, program_of[p],
             traces[p].n, budget[p], weight_of[p], soak_faults_ok[p] ? "" : ", no rollbacks");
  end
  $display(
      "backpressure %0d%%, manager latency up to %0d, checkpoint gaps %0d%%, merge %0b, L1 %0b, checker stalls of %0d cycles",
      bp_pct, mgr_lat_max, ckpt_gap_pct, merge_stores, l1_on, stall_len);

  // checker stalls at random counts of each program, 200 counts apart at least, because a
  // stall that starts as the previous one ends adds up with it towards the compare timeout
  for (int p = 0; p < NumPairs; p++) begin
    longint unsigned points[$];
    repeat ($urandom_range(
        4, 1
    ))
    points.push_back($urandom_range(traces[p].n > 200 ? traces[p].n - 100 : 100, 100));
    points.sort();
    stall_at[2*p+1].delete();
    foreach (points[k])
    if (stall_at[2*p+1].size() == 0 || points[k] >= stall_at[2*p+1][$] + 200)
      stall_at[2*p+1].push_back(points[k]);
  end

  soak_records = 0;
  foreach (soak_upset_kinds[k]) soak_upset_kinds[k] = 0;
endtask

// after configuration: every input routed, and the escalation of an uncorrected error long
// enough for the service of its record to end it
task automatic soak_configure();
  for (int p = 0; p < NumPairs; p++) soak_checker_max[p] = 0;
  configure();
  io_configure();
  irq_configure_all();
  set_ras_policy(0, 1'b0, SoakNmiDelay, SoakNmiDelay);
  clear_marks();
endtask

task automatic soak_expect_empty(int unsigned source);
  logic [31:0] status;
  ras_rec_t rec;
  u_apb.read(rec_reg(source, OffErrStatus), status);
  if (status[0]) begin
    fail(
        $sformatf(
        "record %0d holds kind %0d (%s), expected none", source, status[8:4], kind_name(status[8:4])
        ));
    read_record(source, rec);
  end
endtask

// the mismatch record of the detection, as software would read, clear and acknowledge it
task automatic soak_service(int unsigned p, err_kind_e kind, longint unsigned store_index);
  ras_rec_t rec;
  int unsigned source;
  source = 7 * p + SrcMismatch;
  soak_apb_take();
  read_record(source, rec);
  soak_records++;
  if (!rec.status[0]) begin
    fail($sformatf("pair %0d rolled back with no mismatch record", p));
  end else begin
    if (rec.status[1]) fail($sformatf("record %0d shows overflow for one detection", source));
    if (rec.status[3:2] != SevUncorrected)
      fail($sformatf(
           "record %0d severity %0d, expected %0d", source, rec.status[3:2], SevUncorrected));

    // a store flip may show in any field, the others name their kind
    if (kind == ErrMmAddr) begin
      longint unsigned want;
      longint unsigned apart;

      // either core's address of the beat, which a merged store aligns to 16 bytes
      want  = traces[p].recs[store_index].addr;
      apart = (rec.addr ^ want) & ~64'hf;
      if (!(rec.status[8:4] inside {ErrMmAddr, ErrMmData, ErrMmStrb, ErrMmAttr, ErrMmEpoch}))
        fail($sformatf(
             "record %0d kind %0d (%s) for a store upset",
             source,
             rec.status[8:4],
             kind_name(
                 rec.status[8:4]
             )
             ));
      else if (apart >= 64'h100_0000 || $countones(apart) > 1)
        fail($sformatf(
             "record %0d address 0x%0h, the upset store %0d is at 0x%0h",
             source,
             rec.addr,
             store_index,
             want
             ));
    end else if (rec.status[8:4] != kind) begin
      fail($sformatf(
           "record %0d kind %0d (%s), expected %s",
           source,
           rec.status[8:4],
           kind_name(
               rec.status[8:4]
           ),
           kind.name()
           ));
    end else if (rec.addr != 0) begin
      fail($sformatf("record %0d address 0x%0h, expected 0 for %s", source, rec.addr, kind.name()));
    end
  end
  for (int s = 1; s < 7; s++) soak_expect_empty(7 * p + s);
  soak_expect_empty(SrcSbuf);
  soak_expect_empty(SrcFifo);
  u_apb.write(rec_reg(source, OffErrStatus), 32'h3);
  u_apb.write(RegRasAck, 32'(1) << p);
  soak_apb_give();
endtask

// the epoch that failed commits, and one more, before the pair takes its next fault
task automatic soak_space(int unsigned p);
  logic [31:0] commits_at, commits_now;
  soak_apb_take();
  u_apb.read(pair_reg(p, OffCommits), commits_at);
  soak_apb_give();
  do begin
    soak_wait(64);
    soak_apb_take();
    u_apb.read(pair_reg(p, OffCommits), commits_now);
    soak_apb_give();
  end while (commits_now - commits_at < 2 && !programs_done() && !soak_stop);
endtask

task automatic soak_wait_restart(int unsigned p, string what);
  longint unsigned start;
  start = cycle;
  while ((refs[p].fault_pending || refs[p].halted) && cycle - start < 40000 && !soak_stop)
    @(posedge clk);
  if (refs[p].fault_pending || refs[p].halted) begin
    if (soak_stop) return;
    fail($sformatf("pair %0d: %s never rolled back", p, what));
    dump_ports();
    dump_status();
    finish_test();
  end
endtask

task automatic soak_upset(int unsigned p, int unsigned c, longint unsigned point);
  fault_kind_e kind;
  longint unsigned index;
  kind = fault_kind_e'($urandom_range(4, 1));

  // a flipped address of a shared-page store leaves every region
  if (kind == FaultAddr) begin
    longint signed store;
    store = soak_store_from(p, point);
    if (store >= 0 && is_io_addr(traces[p].recs[store].addr)) kind = FaultData;
  end
  fault_kind[c]  = kind;
  fault_point[c] = point;
  fault_bit[c]   = $urandom;
  fault_armed[c] = 1;
  while (fault_armed[c] && ctrl_in[c].retired < traces[p].n && !soak_stop) @(posedge clk);
  if (fault_armed[c]) begin
    fault_armed[c] = 0;
    soak_upsets_claimed--;
    return;
  end
  index = refs[p].fault_bound;
  soak_upsets_done++;
  soak_upset_kinds[int'(kind)]++;
  soak_wait_restart(p, $sformatf("%s flip on core %0d", kind.name(), c));
  if (soak_stop) return;
  soak_service(p, kind == FaultCkpt ? ErrMmSig : ErrMmAddr, index);
endtask

task automatic soak_force(int unsigned p);
  int unsigned rollbacks_seen;
  longint unsigned start;
  logic [31:0] value;

  // one arming at a time, because a second write replaces the first
  while (soak_forcing && !soak_stop) @(posedge clk);
  if (soak_stop) return;
  soak_forcing = 1;
  soak_expect_halt[p] = 1;
  rollbacks_seen = refs[p].rollbacks;
  $display("[%0d] forced mismatch of pair %0d", cycle, p);
  soak_apb_take();
  u_apb.write(RegErrInject, 32'h1 | (32'(ErrTargetForced) << 4) | (32'(p) << 8));
  soak_apb_give();
  start = cycle;
  while (refs[p].rollbacks == rollbacks_seen && cycle - start < 4000 && !soak_stop) @(posedge clk);
  @(posedge clk);
  soak_forcing = 0;
  soak_expect_halt[p] = 0;
  if (soak_stop) return;
  if (refs[p].rollbacks == rollbacks_seen) begin
    fail($sformatf("forced mismatch of pair %0d did not roll it back", p));
    return;
  end
  soak_forced_done++;
  soak_wait_restart(p, "forced mismatch");
  if (soak_stop) return;
  soak_apb_take();
  u_apb.read(RegErrInject, value);
  soak_apb_give();
  if (value[0]) fail($sformatf("ERR_INJECT 0x%08h still armed after the forced mismatch", value));
  soak_service(p, ErrForced, 0);
endtask

// faults of one pair, one at a time, while its program has room left
task automatic soak_faults(int unsigned p, int unsigned upsets, int unsigned forced);
  if (!pair_on[p] || !soak_faults_ok[p]) return;
  while (!soak_stop && (soak_upsets_claimed < upsets || soak_forced_claimed < forced)) begin
    int unsigned c;
    longint unsigned now, left;
    soak_wait($urandom_range(1500, 20));
    if (soak_stop) break;
    c   = 2 * p + $urandom_range(1);
    now = ctrl_in[c].retired;
    if (now + 300 > traces[p].n) break;
    left = traces[p].n - now;
    if (soak_forced_claimed < forced && (soak_upsets_claimed >= upsets || $urandom_range(
            4
        ) == 0)) begin
      soak_forced_claimed++;
      soak_force(p);
    end else begin
      soak_upsets_claimed++;
      soak_upset(p, c, now + $urandom_range(left > 1000 ? 800 : left - 200, 30));
    end
    if (soak_stop) break;
    soak_space(p);
  end
endtask

// edges on inputs routed to pairs that have room left for the delivery
task automatic soak_irqs(int unsigned edges);
  while (!soak_stop && !programs_done() && soak_irqs_raised < edges) begin
    int unsigned p, id;
    int unsigned open[$];
    soak_wait(soak_irqs_raised == 0 ? $urandom_range(400, 50) : $urandom_range(1500, 100));
    if (soak_stop) break;
    for (int q = 0; q < NumPairs; q++)
    if (pair_on[q] && ctrl_in[2*q].retired + 200 <= traces[q].n) open.push_back(q);
    if (open.size() == 0) continue;
    p  = open[$urandom_range(open.size()-1)];
    id = p + NumPairs * $urandom_range(56 / NumPairs - 1);
    if (refs[p].irq.pending.exists(id)) continue;
    irq_raise(id);
    soak_irqs_raised++;
  end
endtask

// traffic until every program is done, or until stop_after cycles have passed
task automatic soak_traffic(int unsigned upsets, int unsigned forced, int unsigned edges,
                            longint unsigned stop_after);
  longint unsigned start;
  start = cycle;
  soak_stop = 0;
  soak_apb_busy = 0;
  soak_forcing = 0;
  soak_upsets_done = 0;
  soak_upsets_claimed = 0;
  soak_forced_done = 0;
  soak_forced_claimed = 0;
  soak_irqs_raised = 0;
  soak_on = 1;
  fork
    begin
      for (int p = 0; p < NumPairs; p++) begin
        soak_expect_halt[p] = 0;
        fork
          automatic int unsigned pair = p;
          soak_faults(pair, upsets, forced);
        join_none
      end
      fork
        soak_irqs(edges);
      join_none
      if (stop_after != 0) begin
        while (cycle - start < stop_after && !programs_done()) @(posedge clk);
        soak_stop = 1;
      end
      wait fork;
    end
  join
endtask

task automatic soak_finish();
  int unsigned rollbacks, replays, delivered, again, stalls, atomics, exclusives;
  logic [31:0] value;
  wait_done();
  io_expect_handler_log();
  check_memory();
  read_counters();
  for (int p = 0; p < NumPairs; p++) refs[p].io.final_check();
  irq_finish(1);

  // both cores took the same interrupts at the same counts, as the handler log holds them
  for (int p = 0; p < NumPairs; p++) begin
    if (irq_taken[2*p].size() != irq_taken[2*p+1].size() ||
        irq_taken[2*p].size() != refs[p].irq.log_count.size()) begin
      fail($sformatf(
           "pair %0d cores took %0d and %0d interrupts, %0d were delivered first",
           p,
           irq_taken[2*p].size(),
           irq_taken[2*p+1].size(),
           refs[p].irq.log_count.size()
           ));
      continue;
    end
    for (int k = 0; k < irq_taken[2*p].size(); k++)
    if (irq_taken[2*p][k].id != irq_taken[2*p+1][k].id ||
          irq_taken[2*p][k].count != irq_taken[2*p+1][k].count ||
          irq_taken[2*p][k].count != refs[p].irq.log_count[k])
      fail($sformatf(
           "pair %0d interrupt %0d taken as %0d at %0d and %0d at %0d, logged at %0d",
           p,
           k,
           irq_taken[2*p][k].id,
           irq_taken[2*p][k].count,
           irq_taken[2*p+1][k].id,
           irq_taken[2*p+1][k].count,
           refs[p].irq.log_count[k]
           ));
  end

  // atomics and exclusive accesses against the ISA simulator
  for (int p = 0; p < NumPairs; p++) begin
    if (soak_has_kind(p, KindAmo, 1)) io_check_shared_amo(p);
    if (soak_has_kind(p, KindLr, 0) || soak_has_kind(p, KindLr, 1)) io_check_lrsc(p);
  end

  // no record, corrected error, NMI, fault or fence that the faults do not explain
  for (int s = 0; s < 30; s++) begin
    soak_expect_empty(s);
    u_apb.read(rec_reg(s, OffErrCount), value);
    if (value[15:0] != 0) fail($sformatf("record %0d counts %0d corrected errors", s, value[15:0]));
  end
  u_apb.read(RegRasStatus, value);
  if (value != 0) fail($sformatf("RAS_STATUS 0x%08h, expected 0", value));
  for (int p = 0; p < NumPairs; p++) begin
    u_apb.read(pair_reg(p, OffStatus), value);
    if (value[1] || value[2]) fail($sformatf("pair %0d status 0x%08h, fenced or halted", p, value));
    if (nmi_rise[p] != 0) fail($sformatf("nmi_o[%0d] rose at cycle %0d", p, nmi_rise[p]));
  end
  if (fault_fall != 0) fail($sformatf("fault_no fell at cycle %0d", fault_fall));

  rollbacks = 0;
  replays = 0;
  delivered = 0;
  again = 0;
  stalls = 0;
  for (int p = 0; p < NumPairs; p++) begin
    rollbacks += refs[p].rollbacks;
    replays += refs[p].io.replays;
    delivered += refs[p].irq.deliveries;
    again += refs[p].irq.redeliveries;
    for (int k = 0; k < stall_at[2*p+1].size(); k++)
    if (stall_at[2*p+1][k] <= soak_checker_max[p]) stalls++;
  end
  atomics = io_atomics.size();
  exclusives = 0;
  for (int p = 0; p < NumPairs; p++) exclusives += io_sc_result[p].size();
  $display(
      "soak: %0d upsets (address %0d, data %0d, strobe %0d, checkpoint %0d), %0d forced mismatches, %0d records serviced, %0d rollbacks, %0d replays from the i/o log, %0d edges raised, %0d deliveries (%0d again after restart), %0d atomic answers, %0d store-conditionals, %0d checker stalls",
      soak_upsets_done, soak_upset_kinds[FaultAddr], soak_upset_kinds[FaultData],
      soak_upset_kinds[FaultStrb], soak_upset_kinds[FaultCkpt], soak_forced_done, soak_records,
      rollbacks, replays, soak_irqs_raised, delivered, again, atomics, exclusives, stalls);
  if (soak_irqs_raised == 0) fail("stimulus: no interrupt edge was raised");
  if (NumPairs > 1 && soak_upsets_done == 0) fail("stimulus: no upset was placed");
endtask

task automatic soak_upset_counts(output int unsigned upsets, output int unsigned forced,
                                 output int unsigned edges);
  if (!$value$plusargs("upsets=%d", upsets)) upsets = 6 * NumPairs;
  if (!$value$plusargs("forced=%d", forced)) forced = NumPairs;
  if (!$value$plusargs("edges=%d", edges)) edges = 6 * NumPairs;
endtask

task automatic soak_test();
  int unsigned upsets, forced, edges;
  soak_upset_counts(upsets, forced, edges);
  soak_setup();
  fork
    soak_monitor();
  join_none
  stop_cores();
  do_reset(5);
  @(posedge clk);
  soak_configure();
  start_cores();
  soak_traffic(upsets, forced, edges, 0);
  soak_finish();
endtask

// the whole block is reset in the middle of the traffic, then every program runs again
// from its start, with faults and edges of its own
task automatic soak_reset_test();
  int unsigned upsets, forced, edges;
  longint unsigned reset_after;
  soak_upset_counts(upsets, forced, edges);
  soak_setup();
  fork
    soak_monitor();
  join_none
  stop_cores();
  do_reset(5);
  @(posedge clk);
  soak_configure();
  start_cores();
  reset_after = $urandom_range(20000, 3000);
  soak_traffic(upsets, forced, edges, reset_after);

  soak_on = 0;
  stop_cores();
  for (int c = 0; c < NumCores; c++) fault_armed[c] = 0;
  irq <= '0;
  for (int p = 0; p < NumPairs; p++)
    if (nmi_rise[p] != 0) fail($sformatf("nmi_o[%0d] rose at cycle %0d", p, nmi_rise[p]));
  if (fault_fall != 0) fail($sformatf("fault_no fell at cycle %0d", fault_fall));
  begin
    int unsigned length, rollbacks, delivered;
    length = $urandom_range(8, 1);
    rollbacks = 0;
    delivered = 0;
    for (int p = 0; p < NumPairs; p++) begin
      rollbacks += refs[p].rollbacks;
      delivered += refs[p].irq.deliveries;
    end
    $display(
        "[%0d] reset asserted for %0d cycles after %0d upsets, %0d forced mismatches, %0d rollbacks, %0d edges and %0d deliveries",
        cycle, length, soak_upsets_done, soak_forced_done, rollbacks, soak_irqs_raised, delivered);
    do_reset(length);
  end

  // the counts of the model start again with the block's
  for (int p = 0; p < NumPairs; p++) begin
    refs[p].rollbacks = 0;
    refs[p].irq.deliveries = 0;
    refs[p].irq.redeliveries = 0;
    refs[p].io.replays = 0;
    refs[p].reset();
    io_sc_result[p].delete();
  end
  io_atomics.delete();
  io_device_writes.delete();
  reload_memory();
  @(posedge clk);

  // reset leaves no record behind
  for (int s = 0; s < 30; s++) soak_expect_empty(s);
  soak_records = 0;
  soak_configure();
  start_cores();
  soak_traffic(upsets, forced, edges, 0);
  soak_finish();
endtask
