// room for the checker's marker in front of the access, and the reach of a device write's
// margin close
localparam int unsigned EarlyFrontGap = 16;
localparam int unsigned EarlyFrontMargin = 15;

typedef struct {
  longint unsigned access;
  longint unsigned upset;
} early_front_t;

// a request that ends the epoch in front of it or a write the compare unit stamps
function automatic bit early_front_blocks(rec_t rec);
  return rec.kind inside {KindStore, KindAmo, KindSc, KindLr} ||
      (rec.kind inside {KindLoad, KindLoadU} && is_device(rec.addr));
endfunction

function automatic bit early_front_kind(string kind, rec_t rec);
  case (kind)
    "dev_read": return rec.kind inside {KindLoad, KindLoadU} && is_device(rec.addr);
    "shared_atomic": return rec.kind == KindAmo && is_shared(rec.addr);
    default: return rec.kind == KindStore && !is_device(rec.addr);
  endcase
endfunction

// accesses of the kind that need a close in front, each with the count right behind the last
// request before it, where the checker's upset ends the epoch
function automatic void early_front_candidates(int unsigned pair, string kind,
                                               ref early_front_t found[$]);
  found.delete();
  for (longint unsigned i = 1; i < traces[pair].n; i++) begin
    longint signed w;
    rec_t rec;
    early_front_t entry;
    rec = traces[pair].recs[i];
    if (!early_front_kind(kind, rec)) continue;
    w = longint'(i) - 1;
    while (w >= 0 && !early_front_blocks(traces[pair].recs[w])) w--;
    if (w < 0) continue;
    entry.access = i;
    entry.upset  = longint'(w) + 1;

    // the first store after a device write lies within the write's margin close
    if (kind == "after_dev_write") begin
      bit device_write;
      rec = traces[pair].recs[w];
      device_write = rec.kind == KindStore && is_device(rec.addr);
      if (!device_write || i - entry.upset < 2 || i - longint'(w) > EarlyFrontMargin) continue;
    end else if (i - entry.upset < EarlyFrontGap) begin
      continue;
    end
    found.push_back(entry);
  end
endfunction

// the checker of one pair (+pair) ends epoch N at a count x below its limit, away from WFI, and
// the main core's next request is one that needs a close in front: a device read
// (+kind=dev_read), a shared atomic (+kind=shared_atomic) or the first ordinary store after a
// device write (+kind=after_dev_write). The close cannot come, because the checker has left N.
// The checker is then ahead in the checkpoint stream, so the compare times out PAIR_TIMEOUT
// stall cycles after the pair's last compare, response or paired checkpoint word, the pair
// rolls back once, N is replayed and every program ends at its image. Every pair runs.
task automatic rules_early_front_test();
  string kind;
  int unsigned pair, main_core, check_core;
  early_front_t found[$];
  early_front_t pick;
  longint unsigned start, marker_cycle, marker_at, check_limit, main_limit, main_then;
  longint unsigned access_cycle, last_progress, since, words_main, words_check;
  bit close_before, waited, main_moved, main_closed, main_taken;
  logic [31:0] status;

  if (!$value$plusargs("kind=%s", kind)) kind = "dev_read";
  pair       = first_pair_arg();
  main_core  = 2 * pair;
  check_core = main_core + 1;
  case (kind)
    "dev_read", "after_dev_write": select_pairs("io_dev_front", NumPairs);
    "shared_atomic": select_pairs("io_amo_shared", NumPairs);
    default: begin
      fail($sformatf(
           "test setup: +kind=%s, expected dev_read, shared_atomic or after_dev_write", kind));
      return;
    end
  endcase
  for (int p = 0; p < NumPairs; p++) budget[p] = HangBudget;
  io_prepare();

  // the access and the upset count, from the trace
  early_front_candidates(pair, kind, found);
  if (found.size() == 0) begin
    fail($sformatf(
         "test setup: program %s has no %s with room in front of it", program_of[pair], kind));
    return;
  end
  pick = found[$urandom_range(found.size()-1)];
  marker_count[check_core] = pick.upset;
  marker_armed[check_core] = 1;
  $display("pair %0d: checker ends its epoch at count %0d, main core's %s at %0d (0x%0h)", pair,
           pick.upset, kind, pick.access, traces[pair].recs[pick.access].addr);

  rules_begin();
  clear_marks();
  do_reset(5);
  @(posedge clk);
  configure();
  io_configure();
  u_apb.write(pair_reg(pair, OffTimeout), HangTimeout);
  start_cores();

  // the upset, the access and the wait, up to the halt
  start         = cycle;
  marker_cycle  = 0;
  marker_at     = 0;
  check_limit   = 0;
  main_limit    = 0;
  main_then     = 0;
  close_before  = 0;
  access_cycle  = 0;
  last_progress = 0;
  words_main    = 0;
  words_check   = 0;
  main_moved    = 0;
  main_closed   = 0;
  main_taken    = 0;
  waited        = 0;
  while (cycle - start < HangLimit && !programs_done()) begin
    longint unsigned paired;
    @(posedge clk);
    if (ctrl_out[main_core].halt) break;

    if (marker_cycle == 0 && ctrl_in[check_core].marker &&
        ctrl_in[check_core].retired < ctrl_out[check_core].limit) begin
      marker_cycle = cycle;
      marker_at    = ctrl_in[check_core].retired;
      check_limit  = ctrl_out[check_core].limit;
      main_limit   = ctrl_out[main_core].limit;
      $display(
          "[%0d] checker's marker at %0d below its limit %0d, close_req %0b before it, main core at %0d limit %0d",
          cycle, marker_at, check_limit, close_before, ctrl_in[main_core].retired, main_limit);
    end
    if (marker_cycle == 0) begin
      close_before = ctrl_out[check_core].close_req;
      main_then    = ctrl_in[main_core].retired;
    end

    if (access_cycle == 0 && ctrl_in[main_core].retired == pick.access &&
        (kind == "dev_read" ? core_req[main_core].ar_valid : core_req[main_core].aw_valid)) begin
      access_cycle = cycle;
      $display("[%0d] main core presents its %s at 0x%0h, limit %0d", cycle, kind,
               kind == "dev_read" ? core_req[main_core].ar.addr : core_req[main_core].aw.addr,
               ctrl_out[main_core].limit);
    end
    if (access_cycle != 0) begin
      if (ctrl_in[main_core].retired != pick.access) main_moved = 1;
      if (ctrl_in[main_core].marker || ctrl_out[main_core].limit <= pick.access) main_closed = 1;
      if (core_req[main_core].w_valid && core_rsp[main_core].w_ready) main_taken = 1;
    end

    // compares, answers the checker takes and paired checkpoint words. The checker's AR of the
    // held device read is left out, because the main core's copy is held by the block and need
    // not be compared.
    if ((core_rsp[check_core].r_valid && core_req[check_core].r_ready) ||
        (core_rsp[check_core].b_valid && core_req[check_core].b_ready))
      last_progress = cycle;
    if ((core_req[check_core].w_valid && core_rsp[check_core].w_ready) ||
        (core_req[check_core].ar_valid && core_rsp[check_core].ar_ready &&
         ctrl_in[check_core].retired != pick.access))
      last_progress = cycle + 1;
    paired = words_main < words_check ? words_main : words_check;
    if (ctrl_in[main_core].ckpt_valid && ctrl_out[main_core].ckpt_ready) words_main++;
    if (ctrl_in[check_core].ckpt_valid && ctrl_out[check_core].ckpt_ready) words_check++;
    if ((words_main < words_check ? words_main : words_check) > paired) last_progress = cycle + 1;

    since = last_progress > marker_cycle ? last_progress : marker_cycle;
    if (access_cycle != 0 && marker_cycle != 0 && cycle > (since > access_cycle ? since :
        access_cycle) + HangTimeout + HangGrace) begin
      waited = 1;
      break;
    end
  end

  // the setup: an upset marker, then the access, held below the main core's limit
  if (marker_cycle == 0 || access_cycle == 0) begin
    fail($sformatf(
         "test setup: checker's marker below its limit at %0d, main core's %s at count %0d presented at %0d",
         marker_cycle,
         kind,
         pick.access,
         access_cycle
         ));
    dump_ports();
    dump_status();
    finish_test();
  end
  if (marker_at != pick.upset || (close_before && main_then <= marker_at))
    fail($sformatf(
         "test setup: checker's marker at %0d (expected %0d), close_req %0b before it with the main core at %0d",
         marker_at,
         pick.upset,
         close_before,
         main_then
         ));
  if (access_cycle <= marker_cycle || main_limit <= pick.access)
    fail($sformatf(
         "test setup: main core's access presented at %0d, the checker's marker at %0d, main core's limit %0d then, access at %0d",
         access_cycle,
         marker_cycle,
         main_limit,
         pick.access
         ));
  if (main_moved || main_closed || main_taken)
    fail($sformatf(
         "test setup: main core's access at %0d did not wait (count moved %0b, epoch closed %0b, W beat taken %0b)",
         pick.access,
         main_moved,
         main_closed,
         main_taken
         ));

  // the stall timeout ends the epoch
  if (!ctrl_out[main_core].halt) begin
    u_apb.read(rec_reg(7 * pair + SrcTimeout, OffErrStatus), status);
    fail($sformatf(
         "pair %0d not halted %0d cycles after its last progress at %0d (PAIR_TIMEOUT %0d, timeout record status 0x%03h)%s",
         pair,
         cycle - since,
         since,
         HangTimeout,
         status,
         waited ? "" : ", the programs ended or the run limit was reached"
         ));
    dump_ports();
    dump_status();
    finish_test();
  end
  repeat (2) @(posedge clk);
  $display(
      "[%0d] pair %0d halted at %0d: checker's marker at %0d, access at %0d, last progress at %0d",
      cycle, pair, halt_rise[pair], marker_cycle, access_cycle, since);
  repeat (8) @(posedge clk);
  hang_expect_timeout(pair, since, HangTimeout, 3, 10);

  // the replay of N and the rest of every program
  io_finish();
  if (kind == "shared_atomic") for (int p = 0; p < NumPairs; p++) io_check_shared_amo(p);
  rules_end_checks();
  hang_expect_one_rollback(pair, longint'(pick.access));
  first_others_clean(pair);
endtask
