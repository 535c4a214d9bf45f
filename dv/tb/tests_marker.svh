localparam int unsigned MarkerBudget = 169;
localparam int unsigned MarkerTimeout = 4096;
localparam int unsigned MarkerTries = 16;
localparam longint unsigned MarkerShotWait = 20000;
localparam longint unsigned MarkerHaltWait = 60000;
localparam int unsigned MarkerGrace = 2000;
localparam int unsigned MarkerPrompt = 8;
localparam int unsigned MarkerTie = 4;

// the pair with the upset runs no io_amo, which ends before a few commits and an upset
function automatic string marker_program(bit upset_pair);
  int unsigned pick;
  pick = upset_pair ? $urandom_range(5, 1) : $urandom_range(4);
  case (pick)
    0: return "io_amo";
    1: return "basic";
    2: return "scatter_150";
    3: return "conflict";
    4: return "basic";
    default: return "conflict_spaced";
  endcase
endfunction

// every record of the build is empty but the one kept
task automatic marker_expect_only(int unsigned keep);
  for (int unsigned source = 0; source < 7 * NumPairs; source++)
    if (source != keep) first_expect_empty(source);
  first_expect_empty(SrcSbuf);
  first_expect_empty(SrcFifo);
endtask

// one upset of a core's epoch control per run: from the seed a pair, a core and a count a few
// instructions ahead or a gap below the limit, armed after a few commits of the pair (+pair,
// +core, +prog and +gap override the draws). The first detection of Early ends must roll the
// pair back once and the programs end at their images. Which detection comes first is read off
// the ports: an epoch mismatch once both copies of the first write after the upset are taken, a
// marker mismatch once the partner sends its marker of the epoch, else the stall timeout with a
// main-core write left waiting
task automatic marker_upset_sweep_test();
  string prog, which, seen_kind;
  int unsigned pair, core, partner, main_core, check_core, commits_min, gap, reach, tries, epoch;
  longint unsigned room, span, shot_count, shot_limit, shot_cycle, partner_at_shot, start;
  longint unsigned last_check, last_event, main_wait_from, epoch_seen, marker_seen, halt_cycle;
  longint unsigned first_seen, stamped, main_wait, write_taken[2];
  longint signed write_at;
  bit fired, by_gap, close_before, close_now, main_waiting;
  err_kind_e want, got;
  int unsigned keep;
  logic [31:0] commits, timeout;
  ras_rec_t rec;

  // the draws, in a fixed order
  if (!$value$plusargs("pair=%d", pair)) pair = $urandom_range(NumPairs - 1);
  if (pair >= NumPairs) begin
    fail($sformatf("test setup: pair %0d is not in the build", pair));
    return;
  end
  if (!$value$plusargs("core=%s", which)) which = $urandom_range(1) ? "checker" : "main";
  main_core  = 2 * pair;
  check_core = main_core + 1;
  core       = which == "main" ? main_core : check_core;
  partner    = which == "main" ? check_core : main_core;
  for (int p = 0; p < NumPairs; p++) begin
    pair_on[p]    = 1;
    program_of[p] = marker_program(p == pair);
    budget[p]     = MarkerBudget;
  end
  if ($value$plusargs("prog=%s", prog)) program_of[pair] = prog;
  commits_min = 2 + $urandom_range(3);
  reach       = 8 << $urandom_range(3);
  by_gap      = $urandom_range(3) == 0;
  gap         = $urandom_range(1, 24);
  if ($value$plusargs("gap=%d", gap)) by_gap = 1;
  $display("pair %0d: one marker upset of the %s core, %s, after %0d commits; programs%s", pair,
           which, by_gap ? $sformatf("%0d below its limit", gap) : "at a count", commits_min,
           marker_programs_text());

  io_prepare();
  clear_marks();
  io_start();
  set_ras_policy(pair, 1'b0, 16'hffff, 16'hffff);
  u_apb.read(pair_reg(pair, OffTimeout), timeout);
  if (timeout != MarkerTimeout)
    fail($sformatf(
         "pair %0d PAIR_TIMEOUT reads %0d, its reset value is %0d", pair, timeout, MarkerTimeout));

  do begin
    repeat (64) @(posedge clk);
    u_apb.read(pair_reg(pair, OffCommits), commits);
  end while (commits < commits_min && !programs_done());

  // arm with the limit well ahead, and again in a later epoch when this one ends at its limit
  // first. The core ends its epoch at the first chance at or past the point.
  fired        = 0;
  tries        = 0;
  close_before = 0;
  while (!fired && tries < MarkerTries && !programs_done()) begin
    start = cycle;
    forever begin
      @(posedge clk);
      if (ctrl_out[core].limit > ctrl_in[core].retired + 6 || cycle - start >= MarkerShotWait)
        break;
    end
    room = ctrl_out[core].limit - ctrl_in[core].retired;
    if (room <= 6 || ctrl_in[core].retired + 40 >= traces[pair].n) break;
    tries++;
    span = reach < room ? reach : room - 2;
    if (by_gap && gap + 3 < room) marker_count[core] = ctrl_out[core].limit - gap;
    else marker_count[core] = ctrl_in[core].retired + $urandom_range(1, span);
    by_gap = 0;
    if (reach > 4) reach = reach / 2;
    marker_armed[core] = 1;
    close_before = ctrl_out[core].close_req;
    start = cycle;
    while (!fired && cycle - start < MarkerShotWait) begin
      @(posedge clk);
      close_now = ctrl_out[core].close_req;
      if (ctrl_in[core].marker && !marker_armed[core]) begin
        fired = 1;
        shot_cycle = cycle;
        shot_count = ctrl_in[core].retired;
        shot_limit = ctrl_out[core].limit;
        partner_at_shot = ctrl_in[partner].retired;
      end else begin
        close_before = close_now;
        if (ctrl_in[core].marker || ctrl_in[core].retired >= traces[pair].n) break;
      end
    end
    marker_armed[core] = 0;
    marker_count[core] = 0;
  end
  if (!fired) begin
    fail($sformatf("test setup: core %0d never ended an epoch early in %0d tries", core, tries));
    return;
  end
  if (halts_seen[pair] != 0) begin
    fail($sformatf("pair %0d halted %0d times before the upset", pair, halts_seen[pair]));
    return;
  end

  // the epoch that the upset ends, by its place in the core's markers since reset
  epoch = marker_at[core].size();
  foreach (marker_at[core][k]) if (marker_at[core][k] == shot_count) epoch = k;
  write_at = marker_first_write(pair, shot_count, traces[pair].n);
  $display(
      "[%0d] core %0d ended epoch %0d at %0d below limit %0d (try %0d), partner at %0d, close requested %0b, first write after it %0d (0x%0h)",
      shot_cycle, core, epoch, shot_count, shot_limit, tries, partner_at_shot, close_before,
      write_at, write_at >= 0 ? traces[pair].recs[write_at].addr : 0);
  if (epoch < 2 || epoch >= marker_at[core].size()) begin
    fail($sformatf(
         "test setup: the upset count %0d is not among core %0d's markers", shot_count, core));
    return;
  end
  if (close_before && partner_at_shot <= shot_count) begin
    fail($sformatf(
         "test setup: a close was requested in the cycle before the upset marker at %0d and the partner stood at %0d, so the block may take it as an end at WFI",
         shot_count,
         partner_at_shot
         ));
    return;
  end

  // both copies of the first write after the upset, the partner's marker, transfers that end
  // a stall and the main core's write left waiting, up to the halt
  last_check     = shot_cycle;
  last_event     = shot_cycle;
  main_wait_from = shot_cycle;
  epoch_seen     = 0;
  for (int c = 0; c < 2; c++)
    write_taken[c] = write_at >= 0 && ctrl_in[main_core+c].retired > longint'(write_at) ?
        shot_cycle : 0;
  marker_seen = marker_at[partner].size() > epoch ? shot_cycle : 0;
  forever begin
    @(posedge clk);
    if (ctrl_out[main_core].halt || cycle - last_event > MarkerTimeout + MarkerGrace ||
        cycle - shot_cycle > MarkerHaltWait)
      break;
    if (core_port_transfer(check_core)) last_check = cycle;
    if (last_check > last_event) last_event = last_check;
    if ((ctrl_in[main_core].ckpt_valid && ctrl_out[main_core].ckpt_ready) ||
        (ctrl_in[check_core].ckpt_valid && ctrl_out[check_core].ckpt_ready))
      last_event = cycle;
    if (!(core_req[main_core].aw_valid || core_req[main_core].w_valid) ||
        (core_req[main_core].aw_valid && core_rsp[main_core].aw_ready) ||
        (core_req[main_core].w_valid && core_rsp[main_core].w_ready))
      main_wait_from = cycle + 1;
    for (int c = 0; c < 2; c++)
    if (write_taken[c] == 0 && write_at >= 0 &&
          (ctrl_in[main_core+c].retired > longint'(write_at) ||
           (ctrl_in[main_core+c].retired == longint'(write_at) && core_req[main_core+c].w_valid &&
            core_rsp[main_core+c].w_ready && core_req[main_core+c].w.last)))
      write_taken[c] = cycle;
    if (epoch_seen == 0 && write_taken[0] != 0 && write_taken[1] != 0) epoch_seen = cycle;
    if (marker_seen == 0 && marker_at[partner].size() > epoch) marker_seen = cycle;
  end
  main_waiting = core_req[main_core].aw_valid || core_req[main_core].w_valid;
  main_wait = cycle - main_wait_from;

  if (!ctrl_out[main_core].halt) begin
    fail($sformatf(
         "pair %0d not halted %0d cycles after the upset at %0d, last checker transfer at %0d, last stall-ending event at %0d",
         pair,
         cycle - shot_cycle,
         shot_cycle,
         last_check,
         last_event
         ));
    dump_ports();
    dump_status();
    read_record(7 * pair + SrcMismatch, rec);
    read_record(7 * pair + SrcTimeout, rec);
    finish_test();
  end

  // the first detection from what the ports showed before the halt. An epoch mismatch needs the
  // partner's copy of the write in the ended epoch, so the partner's marker must lie past it
  if (epoch_seen != 0 && marker_seen != 0 && marker_at[partner][epoch] <= longint'(write_at))
    epoch_seen = 0;
  if (marker_seen != 0 && marker_at[partner][epoch] == shot_count)
    fail($sformatf(
         "pair %0d: the partner ended epoch %0d at the upset count %0d as well",
         pair,
         epoch,
         shot_count
         ));
  if (epoch_seen != 0 && (marker_seen == 0 || epoch_seen < marker_seen)) begin
    want = ErrMmEpoch;
    first_seen = epoch_seen;
  end else if (marker_seen != 0) begin
    want = ErrMmMarker;
    first_seen = marker_seen;
  end else begin
    want = ErrTimeout;
    first_seen = 0;
  end
  repeat (8) @(posedge clk);
  halt_cycle = halt_rise[pair];
  read_record(7 * pair + SrcMismatch, rec);
  keep = 7 * pair + SrcMismatch;
  if (!rec.status[0]) begin
    read_record(7 * pair + SrcTimeout, rec);
    keep = 7 * pair + SrcTimeout;
  end
  got = err_kind_e'(rec.status[8:4]);
  seen_kind = rec.status[0] ? kind_name(rec.status[8:4]) : "none";
  $display(
      "[%0d] pair %0d halted at %0d: both copies of the write taken at %0d, partner's marker at %0d, last checker transfer at %0d, last stall-ending event at %0d, main write waiting %0d cycles; expected %s, recorded %s",
      cycle, pair, halt_cycle, epoch_seen, marker_seen, last_check, last_event,
      main_waiting ? main_wait : 0, want.name(), seen_kind);

  // the record of the first detection, and none of another kind
  if (epoch_seen != 0 && marker_seen != 0 &&
      (epoch_seen > marker_seen ? epoch_seen - marker_seen : marker_seen - epoch_seen) <= MarkerTie &&
      got inside {ErrMmEpoch, ErrMmMarker})
    want = got;
  expect_record(rec, keep, want, SevUncorrected);
  if (rec.status[1]) fail($sformatf("record %0d shows overflow for one upset", keep));
  marker_expect_only(keep);
  stamped = stamp_cycle(rec.stamp);
  if (stamped < shot_cycle || stamped > halt_cycle)
    fail($sformatf(
         "record %0d stamped at cycle %0d, outside the upset at %0d and the halt at %0d",
         keep,
         stamped,
         shot_cycle,
         halt_cycle
         ));
  case (want)
    ErrMmEpoch: begin
      if (rec.addr != traces[pair].recs[write_at].addr)
        fail($sformatf(
             "epoch mismatch record address 0x%0h, the first write after the upset is at 0x%0h",
             rec.addr,
             traces[pair].recs[write_at].addr
             ));
    end
    ErrMmMarker: begin
      if (rec.addr != 0)
        fail($sformatf("marker mismatch record address 0x%0h, expected 0", rec.addr));
    end
    default: begin
      if (rec.addr != 0)
        fail($sformatf("timeout record address 0x%0h, no main-core beat was waiting", rec.addr));
      if (stamped + MarkerPrompt < last_check + MarkerTimeout ||
          stamped > last_event + MarkerTimeout + 2 * MarkerPrompt)
        fail($sformatf(
             "timeout recorded at %0d, expected PAIR_TIMEOUT (%0d) cycles after the last checker transfer at %0d or the last checkpoint word at %0d",
             stamped,
             MarkerTimeout,
             last_check,
             last_event
             ));
      if (!main_waiting)
        fail($sformatf("pair %0d timed out with no main-core write presented", pair));
      else if (main_wait < MarkerPrompt)
        fail($sformatf(
             "pair %0d timed out with the main core's write waiting %0d cycles", pair, main_wait));
    end
  endcase
  if (first_seen != 0 && halt_cycle > first_seen + MarkerPrompt)
    fail($sformatf(
         "pair %0d halted at %0d, %0d cycles after the detection that the ports showed at %0d",
         pair,
         halt_cycle,
         halt_cycle - first_seen,
         first_seen
         ));

  // the replay runs to the end, back from the last or the one before last epoch end
  io_finish();
  hang_expect_one_rollback(pair, longint'(shot_count));
  if (refs[pair].rollbacks != 1)
    fail($sformatf("pair %0d rolled back %0d times for one upset", pair, refs[pair].rollbacks));
  if (restored_at[main_core] != marker_at[core][epoch-1] &&
      restored_at[main_core] != marker_at[core][epoch-2])
    fail($sformatf(
         "pair %0d restored count %0d, epochs %0d and %0d ended at %0d and %0d",
         pair,
         restored_at[main_core],
         epoch - 2,
         epoch - 1,
         marker_at[core][epoch-2],
         marker_at[core][epoch-1]
         ));
  first_others_clean(pair);
endtask

function automatic string marker_programs_text();
  string text;
  text = "";
  for (int p = 0; p < NumPairs; p++) text = {text, " ", program_of[p]};
  return text;
endfunction
