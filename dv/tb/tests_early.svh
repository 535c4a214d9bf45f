localparam int unsigned EarlyBudgetLarge = 169;
localparam int unsigned EarlyBudgetSmall = 400;
localparam int unsigned EarlyCommitsFirst = 4;
localparam longint unsigned EarlyMarkerWait = 20000;
localparam longint unsigned EarlyGrace = 2000;

// lines of one set that a pair holds uncommitted before its next line there is refused: one
// for each of four active pairs (set rule), every way for a lone pair (set full)
localparam int unsigned EarlySetLines = NumPairs == 4 ? 1 : NumWays;

// last request taken or response taken at either core of the watched pair, up to its halt
bit              early_watch;
int unsigned     early_pair;
longint unsigned early_last;

initial early_watch = 0;

// an AR or W beat accepted, or an R or B beat taken, at core c's port in this cycle
function automatic bit core_port_transfer(int unsigned c);
  return (core_req[c].ar_valid && core_rsp[c].ar_ready) ||
      (core_req[c].w_valid && core_rsp[c].w_ready) ||
      (core_rsp[c].r_valid && core_req[c].r_ready) || (core_rsp[c].b_valid && core_req[c].b_ready);
endfunction

always @(posedge clk) begin
  if (rst_n && early_watch && !ctrl_out[2*early_pair].halt)
    for (int c = 2 * early_pair; c < 2 * early_pair + 2; c++)
    if (core_port_transfer(c)) early_last = cycle;
end

// trace index of the store after a, when it writes another line of a's set with loads between
// it and a (loads set) or with none, or -1
function automatic longint signed early_next_store(int unsigned pair, longint unsigned a,
                                                   bit loads);
  bit   seen_load;
  rec_t first;
  first = traces[pair].recs[a];
  if (first.kind != KindStore) return -1;
  seen_load = 0;
  for (longint unsigned i = a + 1; i < traces[pair].n; i++) begin
    rec_t rec;
    rec = traces[pair].recs[i];
    if (rec.kind inside {KindLoad, KindLoadU}) seen_load = 1;
    if (rec.kind inside {KindAmo, KindLr, KindSc}) return -1;
    if (rec.kind != KindStore) continue;
    if (seen_load != loads || (rec.addr >> LineOffW) == (first.addr >> LineOffW) ||
        (rec.addr >> LineOffW) % NumSets != (first.addr >> LineOffW) % NumSets)
      return -1;
    return longint'(i);
  end
  return -1;
endfunction

// the checker ends epoch N early, right after the store A that fills the pair's share of the
// conflict set. The main core's next store B to that set is then refused, and the close in
// front that would end N cannot come, so the main core waits at B below its limit while the
// checker's copy of B waits for it. The compare times out PAIR_TIMEOUT cycles after the pair's
// last transfer, the pair rolls back once, replays N and the programs end at their image
// (+pair, +timeout, +loads for loads between A and B)
task automatic rules_early_refuse_test();
  int unsigned pair, main_core, check_core, held, timeout;
  bit loads, close_before, marker_bad;
  longint signed a, b, x;
  longint unsigned epoch_start, marker_at, b_at, main_wait, check_wait, main_taken, check_taken;
  longint unsigned restart_at, main_limit, start;
  logic [31:0] value, commits_restart;

  pair       = first_pair_arg();
  loads      = $test$plusargs("loads");
  main_core  = 2 * pair;
  check_core = main_core + 1;
  select_pairs("conflict_spaced", NumPairs);
  for (int p = 0; p < NumPairs; p++)
    budget[p] = EarlySetLines == 1 ? EarlyBudgetLarge : EarlyBudgetSmall;
  rules_begin();
  start_run();
  if ($value$plusargs("timeout=%d", timeout)) u_apb.write(pair_reg(pair, OffTimeout), timeout);
  u_apb.read(pair_reg(pair, OffTimeout), value);
  timeout     = value[15:0];
  early_pair  = pair;
  early_last  = 0;
  early_watch = 1;
  clear_marks();
  start_cores();

  do begin
    repeat (64) @(posedge clk);
    u_apb.read(pair_reg(pair, OffCommits), value);
  end while (value < EarlyCommitsFirst && !programs_done());

  // store A: the main core's line that fills the pair's share of the set in its epoch,
  // counted from the next marker on
  a = -1;
  b = -1;
  held = EarlySetLines;
  epoch_start = 0;
  while (b < 0 && ctrl_in[main_core].retired < traces[pair].n) begin
    @(posedge clk);
    if (ctrl_in[main_core].marker) begin
      held = 0;
      epoch_start = ctrl_in[main_core].retired;
    end else if (core_req[main_core].w_valid && core_rsp[main_core].w_ready &&
                 core_req[main_core].w.last) begin
      held++;
      if (held == EarlySetLines) begin
        a = longint'(ctrl_in[main_core].retired);
        b = early_next_store(pair, a, loads);
        if (b >= longint'(ctrl_out[main_core].limit) || ctrl_in[check_core].retired > longint'(a))
          b = -1;
      end
    end
  end
  if (b < 0) begin
    fail($sformatf("test setup: main core of pair %0d found no store to end its checker after", pair
         ));
    return;
  end

  // the checker retires A together with a register-only instruction behind it
  x = a + (traces[pair].recs[a+1].kind == KindOther ? 2 : 1);
  marker_count[check_core] = x;
  marker_armed[check_core] = 1;
  $display(
      "[%0d] epoch from %0d: store A at %0d (0x%0h), B at %0d (0x%0h), main limit %0d, checker at %0d ends at %0d",
      cycle, epoch_start, a, traces[pair].recs[a].addr, b, traces[pair].recs[b].addr,
      ctrl_out[main_core].limit, ctrl_in[check_core].retired, x);

  // the checker's early marker, then both copies of B waiting up to the halt
  start        = cycle;
  marker_at    = 0;
  marker_bad   = 0;
  close_before = 0;
  main_limit   = 0;
  b_at         = 0;
  main_wait    = 0;
  check_wait   = 0;
  main_taken   = 0;
  check_taken  = 0;
  forever begin
    @(posedge clk);
    if (ctrl_out[main_core].halt) break;
    if (ctrl_in[check_core].marker && marker_at == 0) begin
      marker_at = cycle;
      main_limit = ctrl_out[main_core].limit;
      marker_bad = ctrl_in[check_core].retired != longint'(x) ||
          ctrl_in[check_core].retired >= ctrl_out[check_core].limit ||
          close_before || ctrl_out[check_core].close_req;
      $display("[%0d] checker's marker at %0d, its limit %0d, main core at %0d limit %0d", cycle,
               ctrl_in[check_core].retired, ctrl_out[check_core].limit, ctrl_in[main_core].retired,
               main_limit);
    end
    close_before = ctrl_out[check_core].close_req;
    if (marker_at != 0 && ctrl_out[main_core].limit < main_limit)
      main_limit = ctrl_out[main_core].limit;
    if (ctrl_in[main_core].retired == longint'(b) && core_req[main_core].w_valid) begin
      if (b_at == 0) b_at = cycle;
      if (core_rsp[main_core].w_ready) main_taken = cycle;
      else main_wait++;
    end
    if (ctrl_in[check_core].retired == longint'(b) && core_req[check_core].w_valid) begin
      if (core_rsp[check_core].w_ready) check_taken = cycle;
      else check_wait++;
    end
    if (marker_bad || main_taken != 0 || check_taken != 0 ||
        (marker_at == 0 ? cycle - start > EarlyMarkerWait : cycle > early_last + timeout + EarlyGrace))
      break;
  end
  marker_armed[check_core] = 0;

  if (marker_at == 0 || marker_bad || main_limit <= longint'(b))
    fail($sformatf(
         "test setup: checker's marker for count %0d at cycle %0d not an upset below its limit, or main core's limit %0d not above B at %0d",
         x,
         marker_at,
         main_limit,
         b
         ));
  if (b_at == 0 || main_taken != 0 || check_taken != 0 || main_wait < timeout / 2 ||
      check_wait < timeout / 2)
    fail($sformatf(
         "test setup: store B at %0d presented by the main core at %0d, taken at %0d and %0d, W beats waiting %0d (main) and %0d (checker) cycles",
         b,
         b_at,
         main_taken,
         check_taken,
         main_wait,
         check_wait
         ));
  if (!ctrl_out[main_core].halt) begin
    fail($sformatf(
         "pair %0d not halted %0d cycles after its last transfer at %0d (PAIR_TIMEOUT %0d), main core waiting at %0d below limit %0d",
         pair,
         cycle - early_last,
         early_last,
         timeout,
         ctrl_in[main_core].retired,
         ctrl_out[main_core].limit
         ));
    dump_ports();
    dump_status();
    finish_test();
  end
  repeat (2) @(posedge clk);
  $display(
      "[%0d] pair %0d halted at %0d: B waited %0d (main) and %0d (checker) cycles, last transfer at %0d",
      cycle, pair, halt_rise[pair], main_wait, check_wait, early_last);

  // a transfer reaches the compare up to a few cycles after the port, and the halt follows the
  // detection by a cycle
  if (halt_rise[pair] < early_last + timeout - 1 || halt_rise[pair] > early_last + timeout + 9)
    fail($sformatf(
         "pair %0d halted %0d cycles after its last transfer, PAIR_TIMEOUT is %0d",
         pair,
         halt_rise[pair] - early_last,
         timeout
         ));
  start = cycle;
  while (!ctrl_out[main_core].restart && cycle - start < 2 * RestartLimit) @(posedge clk);
  restart_at = cycle;
  if (!ctrl_out[main_core].restart || restart_at + 1 - halt_rise[pair] > RestartLimit)
    fail($sformatf(
         "pair %0d restarted at %0d after halting at %0d", pair, restart_at, halt_rise[pair]));
  u_apb.read(pair_reg(pair, OffCommits), commits_restart);
  hang_expect_timeout(pair, early_last, timeout, 2, 8);

  wait_done();
  early_watch = 0;
  check_memory();
  read_counters();
  rules_end_checks();
  hang_expect_one_rollback(pair, epoch_start);
  first_others_clean(pair);
  if (restored_at[main_core] != epoch_start)
    fail($sformatf(
         "pair %0d restored to %0d, epoch N began at %0d", pair, restored_at[main_core], epoch_start
         ));
  u_apb.read(pair_reg(pair, OffCommits), value);
  if (value <= commits_restart)
    fail($sformatf("pair %0d committed nothing after its restart (%0d commits)", pair, value));
endtask
