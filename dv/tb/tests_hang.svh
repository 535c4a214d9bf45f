localparam int unsigned HangTimeout = 200;
localparam int unsigned HangBudget = 400;
localparam int unsigned HangGrace = 2000;
localparam longint unsigned HangLimit = 60000;

// trace index of the first write of the kind at or after from, or -1
function automatic longint signed hang_write(int unsigned pair, string kind, longint unsigned from);
  for (longint unsigned i = from; i < traces[pair].n; i++) begin
    rec_t rec;
    rec = traces[pair].recs[i];
    case (kind)
      "burst":  if (rec.kind == KindStore && !is_device(rec.addr)) return longint'(i);
      "device": if (rec.kind == KindStore && is_device(rec.addr)) return longint'(i);
      default:  if (rec.kind == KindAmo && !is_device(rec.addr)) return longint'(i);
    endcase
  end
  return -1;
endfunction

function automatic bit hang_same_aw(core_aw_t a, core_aw_t b);
  return a.addr == b.addr && a.len == b.len && a.size == b.size && a.burst == b.burst &&
      a.lock == b.lock && a.user == b.user && a.id == b.id;
endfunction

// the main core stops inside a write whose AW the block has taken: a burst store after its first
// W beat (+kind=burst), a device write (+kind=device) or an atomic (+kind=atomic, in the shared
// page with +shared) before its W beat. The checker's copy has nothing to compare with while the
// main core presents nothing, so the compare times out PAIR_TIMEOUT stall cycles after the
// checker's beat starts waiting or its last transfer, whichever is later, the pair rolls back and
// the program ends at its image (+pair)
task automatic rules_hang_main_kinds_test();
  string kind;
  int unsigned pair, main_core, check_core, beats;
  int unsigned main_beats, check_beats, main_extra;
  longint signed at;
  longint unsigned start, main_aw, main_aw_taken, check_aw, wait_start, stall_start;
  core_aw_t main_req, check_req;
  bit held, shared, right_kind;
  logic [31:0] status;

  if (!$value$plusargs("kind=%s", kind)) kind = "burst";
  shared     = $test$plusargs("shared");
  pair       = first_pair_arg();
  main_core  = 2 * pair;
  check_core = main_core + 1;
  case (kind)
    "burst":  select_pairs("stream", NumPairs);
    "device": select_pairs("io_dev", NumPairs);
    "atomic": select_pairs(shared ? "io_amo_shared" : "io_amo", NumPairs);
    default: begin
      fail($sformatf("test setup: +kind=%s, expected burst, device or atomic", kind));
      return;
    end
  endcase
  for (int p = 0; p < NumPairs; p++) pair_on[p] = p == pair;
  budget[pair] = HangBudget;
  if (kind == "burst") load_programs();
  else io_prepare();

  // the write to cut, well past the first epochs
  at = hang_write(pair, kind, kind == "atomic" ? traces[pair].n / 2 : 1000);
  if (at < 0) begin
    fail($sformatf("test setup: program %s has no %s write to stop in", program_of[pair], kind));
    return;
  end
  beats = 0;
  if (kind == "burst") begin
    shaped_writes[pair].push_back(rules_shape(ShapeFull, longint'(at), traces[pair].recs[at]));
    beats = 1;
  end
  cut_at[main_core]    = longint'(at);
  cut_beats[main_core] = beats;
  $display("pair %0d: main core cuts its %s write at count %0d (0x%0h) after %0d W beats", pair,
           kind, at, traces[pair].recs[at].addr, beats);

  rules_begin();
  clear_marks();
  do_reset(5);
  @(posedge clk);
  configure();
  if (kind != "burst") io_configure();
  u_apb.write(pair_reg(pair, OffTimeout), HangTimeout);
  checker_pair   = pair;
  checker_last   = 0;
  checker_free   = 0;
  checker_frozen = 0;
  watch_checker  = 1;
  start_cores();

  // both cores' copies of the write up to the halt
  start         = cycle;
  main_aw       = 0;
  main_aw_taken = 0;
  main_beats    = 0;
  main_extra    = 0;
  check_aw      = 0;
  check_beats   = 0;
  wait_start    = 0;
  stall_start   = 0;
  held          = 0;
  while (cycle - start < HangLimit) begin
    @(posedge clk);
    if (ctrl_out[main_core].halt) break;
    if (main_aw == 0 && core_req[main_core].aw_valid &&
        ctrl_in[main_core].retired == longint'(at)) begin
      main_aw  = cycle;
      main_req = core_req[main_core].aw;
      $display("[%0d] main core presents the write: aw 0x%0h len %0d size %0d atop 0x%0h", cycle,
               main_req.addr, main_req.len, main_req.size, main_req.user);
      if (reads_out[main_core] != (kind == "atomic" ? 1 : 0))
        fail($sformatf(
             "test setup: main core has %0d reads outstanding at the cut", reads_out[main_core]));
    end
    if (main_aw != 0) begin
      if (core_req[main_core].ar_valid ||
          (core_req[main_core].aw_valid && main_aw_taken != 0) ||
          (core_req[main_core].w_valid && main_beats >= beats) ||
          ctrl_in[main_core].retired != longint'(at))
        main_extra++;
      if (core_req[main_core].aw_valid && core_rsp[main_core].aw_ready) main_aw_taken = cycle;
      if (core_req[main_core].w_valid && core_rsp[main_core].w_ready) main_beats++;
      if (cut_held[main_core]) held = 1;
    end
    if (check_aw == 0 && core_req[check_core].aw_valid &&
        ctrl_in[check_core].retired == longint'(at)) begin
      check_aw  = cycle;
      check_req = core_req[check_core].aw;
      $display("[%0d] checker presents the write, main core's AW %s", cycle,
               main_aw_taken != 0 ? $sformatf("taken at %0d", main_aw_taken) : "not taken");
    end
    if (check_aw != 0) begin
      if (core_req[check_core].w_valid && core_rsp[check_core].w_ready) check_beats++;
      else if (core_req[check_core].w_valid && check_beats == beats && wait_start == 0)
        wait_start = cycle + 1;
    end
    // a checkpoint word or response that the checker takes after its beat starts waiting
    // restarts the count, so the stall then runs from that transfer
    if (wait_start != 0) begin
      stall_start = wait_start > checker_last + 1 ? wait_start : checker_last + 1;
      if (cycle > stall_start + HangTimeout + HangGrace) break;
    end
  end

  // the setup: one kind of write cut where intended, the checker waiting behind it
  if (main_aw == 0 || check_aw == 0 || wait_start == 0) begin
    fail($sformatf(
         "test setup: main core's write at %0d, checker's at %0d, checker waiting from %0d",
         main_aw,
         check_aw,
         wait_start
         ));
    dump_ports();
    finish_test();
  end
  if (!hang_same_aw(check_req, main_req))
    fail($sformatf(
         "test setup: the checker's AW 0x%0h len %0d atop 0x%0h is not the main core's 0x%0h len %0d atop 0x%0h",
         check_req.addr,
         check_req.len,
         check_req.user,
         main_req.addr,
         main_req.len,
         main_req.user
         ));
  case (kind)
    "burst": right_kind = main_req.len == 8'd3 && !is_device(main_req.addr);
    "device": right_kind = main_req.len == 0 && is_device(main_req.addr);
    default:
    right_kind = main_req.user != 0 && !is_device(main_req.addr) &&
        is_shared(main_req.addr) == shared;
  endcase
  if (main_req.lock || (kind != "atomic" && main_req.user != 0)) right_kind = 0;
  if (!right_kind)
    fail($sformatf(
         "test setup: the cut write at 0x%0h len %0d atop 0x%0h lock %0b is not a%s %s write",
         main_req.addr,
         main_req.len,
         main_req.user,
         main_req.lock,
         shared ? " shared" : "",
         kind
         ));
  if (main_aw_taken == 0 || main_beats != beats || main_extra != 0 || !held)
    fail($sformatf(
         "test setup: main core's AW %s, %0d of %0d W beats taken, %0d cycles with another request or count, beat held %0b",
         main_aw_taken != 0 ? "taken" : "never taken",
         main_beats,
         beats,
         main_extra,
         held
         ));
  if (check_beats != beats)
    fail($sformatf(
         "test setup: the checker had %0d W beats taken before the halt, expected %0d",
         check_beats,
         beats
         ));

  if (!ctrl_out[main_core].halt) begin
    u_apb.read(rec_reg(7 * pair + SrcTimeout, OffErrStatus), status);
    fail($sformatf(
         "pair %0d not halted %0d cycles after the stall began at %0d (PAIR_TIMEOUT %0d, timeout record status 0x%03h)",
         pair,
         cycle - stall_start,
         stall_start,
         HangTimeout,
         status
         ));
    dump_ports();
    dump_status();
    finish_test();
  end
  repeat (2) @(posedge clk);
  $display(
      "[%0d] pair %0d halted at %0d: checker's beat waiting from %0d, its last transfer at %0d, stall from %0d",
      cycle, pair, halt_rise[pair], wait_start, checker_last, stall_start);
  if (halt_rise[pair] < stall_start + HangTimeout - 2 ||
      halt_rise[pair] > stall_start + HangTimeout + 10)
    fail($sformatf(
         "pair %0d halted %0d cycles after the stall began, PAIR_TIMEOUT is %0d",
         pair,
         longint'(halt_rise[pair]) - longint'(stall_start),
         HangTimeout
         ));

  // no main-core beat waits, so the record address is 0
  repeat (8) @(posedge clk);
  hang_expect_timeout(pair, stall_start, HangTimeout, 3, 9);

  // the replay runs to the program's end
  if (kind == "burst") begin
    wait_done();
    check_memory();
    read_counters();
  end else begin
    io_finish();
  end
  watch_checker = 0;
  rules_end_checks();
  hang_expect_one_rollback(pair, at);
endtask
