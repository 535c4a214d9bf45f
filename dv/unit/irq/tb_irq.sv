module tb_irq;
  import eb_pkg::*;

  localparam int Main = 0;
  localparam int Chk = 1;
  localparam int RasId = NumIrqs - 1;
  localparam int LogBits = EccCodeW + IrqIdW + EccSynW;
  localparam int RestoreCycles = CkptWords - 2;
  localparam int SigDelay = 6;
  localparam int PendSlack = 5;
  localparam longint PendAgeLimit = 20000;
  localparam int DrainLimit = 40000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // unit under test
  logic        [ NumIrqs-1:0] irq;
  irq_route_t  [ NumIrqs-1:0] route;
  logic                       ras_irq;
  pair_t                      ras_pair;
  epoch_view_t [NumPairs-1:0] view;
  logic        [NumPairs-1:0] active;
  logic        [NumPairs-1:0] halt;
  logic        [NumPairs-1:0] fenced;
  count_t      [NumCores-1:0] retired;
  count_t      [NumCores-1:0] limit;
  logic        [NumPairs-1:0] irq_valid;
  irq_id_t     [NumPairs-1:0] irq_id;
  count_t      [NumPairs-1:0] irq_count;
  logic        [NumPairs-1:0] irq_close;
  logic        [NumPairs-1:0] front_hold;
  inj_cfg_t                   inj;
  logic                       inj_done;
  err_evt_t                   ecc;
  logic        [NumPairs-1:0] fatal;

  eb_irq dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .irq_i        (irq),
      .route_i      (route),
      .ras_irq_i    (ras_irq),
      .ras_pair_i   (ras_pair),
      .view_i       (view),
      .restart_next_i(restart_next),
      .active_i     (active),
      .halt_i       (halt),
      .fenced_i     (fenced),
      .retired_i    (retired),
      .limit_i      (limit),
      .irq_valid_o  (irq_valid),
      .irq_id_o     (irq_id),
      .irq_count_o  (irq_count),
      .irq_close_o  (irq_close),
      .front_hold_o (front_hold),
      .read_behind_i('0),
      .inj_i        (inj),
      .inj_done_o   (inj_done),
      .ecc_o        (ecc),
      .fatal_o      (fatal)
  );

  // epoch control of each pair as the environment
  ctrl_in_t    [NumCores-1:0] ctrl_in;
  pair_cfg_t   [NumPairs-1:0] cfg;
  logic        [NumPairs-1:0] fence_clear;
  logic        [NumPairs-1:0] refuse;
  logic        [NumPairs-1:0] wm_close;
  cmp_status_t [NumPairs-1:0] cmp;
  logic        [NumPairs-1:0] restart;
  logic        [NumPairs-1:0] restart_next;
  logic        [NumPairs-1:0] commit;
  epoch_t      [NumPairs-1:0] commit_epoch;
  logic        [NumPairs-1:0] discard;
  logic        [NumPairs-1:0] restore_start;
  logic        [NumPairs-1:0] restore_done;
  logic        [NumPairs-1:0] close_req;
  err_evt_t    [NumPairs-1:0] mm;
  epoch_t      [NumCores-1:0] core_epoch;

  // the port registers of the block sit in front of both units
  ctrl_in_t [NumCores-1:0] ctrl_reg;

  for (genvar c = 0; c < NumCores; c++) begin : g_port
    // verilator lint_off PINCONNECTEMPTY
    eb_ctrl_in u_ctrl_in (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .ctrl_i      (ctrl_in[c]),
        .ckpt_ready_i(1'b0),
        .discard_i   (discard[c/2]),
        .ctrl_o      (ctrl_reg[c]),
        .ckpt_held_o ()
    );
    // verilator lint_on PINCONNECTEMPTY

    assign retired[c] = ctrl_reg[c].retired;
  end

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    // verilator lint_off PINCONNECTEMPTY
    eb_epoch #(
        .Pair(pair_t'(p))
    ) u_epoch (
        .clk_i           (clk),
        .rst_ni          (rst_n),
        .ctrl_main_i     (ctrl_reg[2*p]),
        .ctrl_chk_i      (ctrl_reg[2*p+1]),
        .limit_main_o    (limit[2*p]),
        .limit_chk_o     (limit[2*p+1]),
        .close_req_o     (close_req[p]),
        .halt_o          (halt[p]),
        .restart_o       (restart[p]),
        .restart_next_o  (restart_next[p]),
        .epoch_main_o    (core_epoch[2*p]),
        .epoch_chk_o     (core_epoch[2*p+1]),
        .retire_ok_main_o(),
        .retire_ok_chk_o (),
        .main_idle_i     (1'b1),
        .chk_idle_i      (1'b1),
        .cfg_i           (cfg[p]),
        .fence_clear_i   (fence_clear[p]),
        .refuse_i        (refuse[p]),
        .refuse_reason_i (refuse[p] ? RefuseSetFull : RefuseNone),
        .close_front_i   (1'b0),
        .close_after_i   (1'b0),
        .close_margin_i  (1'b0),
        .wm_close_i      (wm_close[p]),
        .reclaim_close_i (1'b0),
        .irq_close_i     (irq_close[p]),
        .cmp_i           (cmp[p]),
        .mismatch_i      (mm[p]),
        .gather_valid_i  (1'b0),
        .gather_epoch_i  ('0),
        .flush_o         (),
        .ckpt_done_i     (1'b1),
        .ckpt_free_main_i(1'b1),
        .ckpt_free_chk_i (1'b1),
        .commit_defer_i  (1'b0),
        .front_hold_i    (front_hold[p]),
        .uncorr_i        (1'b0),
        .fatal_i         (fatal[p]),
        .commit_o        (commit[p]),
        .commit_epoch_o  (commit_epoch[p]),
        .discard_o       (discard[p]),
        .restore_start_o (restore_start[p]),
        .restore_done_i  (restore_done[p]),
        .restore_err_i   (1'b0),
        .active_o        (active[p]),
        .fenced_o        (fenced[p]),
        .restoring_o     (),
        .retries_o       (),
        .front_clear_o   (),
        .view_o          (view[p]),
        .err_o           ()
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  int unsigned seed;
  int errors;
  longint cycle;
  logic [63:0] rng;

  function automatic int unsigned rnd();
    rng = rng * 64'd6364136223846793005 + 64'd1442695040888963407;
    return rng[63:32];
  endfunction

  function automatic bit chance(int unsigned per_mille);
    return (rnd() % 1000) < per_mille;
  endfunction

  task automatic fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
    if (errors >= 20) begin
      $display("TEST FAILED with %0d errors", errors);
      $finish;
    end
  endtask

  // interrupt instances of the reference model
  typedef struct {
    int     id;
    int     pair;
    longint arrived;
    bit     delivered;
    longint delivered_at;
    longint count;
    bit     committed;
    bit     lost;
  } inst_t;

  inst_t  insts           [$];
  int     pend_of_input   [NumIrqs];
  int     pend_ras        [NumPairs];
  logic   [NumIrqs-1:0] irq_seen;
  logic   [NumIrqs-1:0] irq_late;

  // reference log, one delivered and uncommitted interrupt per pair
  int     log_inst        [NumPairs];

  // core models
  longint cnt             [NumCores];
  bit     mk              [NumCores];
  bit     mk_sent         [NumCores];
  bit     mk_now          [NumCores];
  bit     ack             [NumCores];
  int     ack_wait        [NumCores];
  bit     halted          [NumCores];
  int     held            [NumCores];
  int     speed           [NumCores];
  int     stall_left      [NumCores];
  int     cur_traps       [NumCores] [$];
  int     ep_traps        [NumCores] [int] [$];
  longint ep_end          [NumCores] [int];
  int     take_ep         [NumCores] [int];

  // pair environment
  longint front_at        [NumPairs];
  bit     front_closed    [NumPairs];
  int     front_wait      [NumPairs];
  longint front_bnd       [NumPairs];
  longint front_bnd_prev  [NumPairs];
  int     ep_a            [NumPairs];
  longint sig_at          [NumPairs];
  bit     sig_told        [NumPairs];
  longint merged_at       [NumIrqs];
  longint edge_at         [NumIrqs];
  longint ras_merged_at   [NumPairs];
  pair_t  route_at_merge  [NumIrqs];
  bit     bad_ep          [NumPairs] [int];
  longint committed_cnt   [NumPairs];
  int     restore_left    [NumPairs];
  int     fence_left      [NumPairs];
  bit     after_fence     [NumPairs];
  int     disable_left    [NumPairs];
  epoch_view_t prev_view  [NumPairs];
  longint prev_retired    [NumCores];
  longint prev2_retired   [NumCores];
  longint prev_limit      [NumCores];

  // knobs
  bit     traffic;
  longint chk_stall_at;
  int     wfi_rate;
  longint wfi_at          [NumPairs];
  int     wfi_wait        [NumPairs];
  bit     wfi_done        [NumCores];
  bit     wake            [NumPairs];
  int     n_wfi_ends;
  int     n_wfi_wakes;
  bit     burst;
  int     arrive_rate;
  int     front_rate;
  int     upset_rate;
  int     wm_rate;
  bit     directed;
  longint directed_fronts [NumPairs] [$];
  longint directed_bad_end[NumPairs] [$];

  // injection expectations
  bit     inj_expect;
  bit     inj_double;
  bit     inj_both;
  int     inj_word;
  int     inj_pair;
  int     inj_wait;
  bit     log_directed;
  err_evt_t log_events[$];
  int     n_two_words;
  int     n_deliveries;
  int     n_replays;
  int     n_holds;
  int     n_front_deliveries;
  int     n_commit_drops;
  int     n_corrected;
  int     n_fatal;
  int     n_rollbacks;
  int     n_fence;
  int     n_resets;
  int     n_first_cycle;
  int     n_halt_deliveries;

  // control inputs of the epoch units, registered from the core models at each edge
  count_t [NumCores-1:0] cnt_q;
  logic   [NumCores-1:0] mk_q;
  logic   [NumCores-1:0] ack_q;

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      ctrl_in[c] = '0;
      ctrl_in[c].retired = cnt_q[c];
      ctrl_in[c].marker = mk_q[c];
      ctrl_in[c].halt_ack = ack_q[c];
    end
  end

  // the program is the same in every replay: a count holds a wfi, a store or other work
  function automatic int unsigned mix(int p, longint k);
    logic [63:0] h;
    h = 64'(k) * 64'd11400714819323198485 + 64'(p) * 64'd40503 + 64'(seed) * 64'd977;
    h = h ^ (h >> 29);
    h = h * 64'd13787848793156543929;
    return h[47:16] % 1000;
  endfunction

  function automatic bit is_wfi(int p, longint k);
    return !directed && wfi_rate > 0 && k > 0 && mix(p, k) < wfi_rate;
  endfunction

  function automatic bit is_store(int p, longint k);
    return mix(p, k) >= 400;
  endfunction

  function automatic longint lim_of(int c);
    return longint'(limit[c]);
  endfunction

  // priority among pending instances: the ras interrupt first, then the lowest input
  function automatic int prio(int inst);
    if (insts[inst].id == RasId && pend_ras[insts[inst].pair] == inst) return -1;
    return insts[inst].id;
  endfunction

  task automatic reset_models();
    for (int c = 0; c < NumCores; c++) begin
      cnt[c] = 0;
      cnt_q[c] = '0;
      mk_q[c] = 1'b0;
      ack_q[c] = 1'b0;
      mk[c] = 0;
      mk_sent[c] = 0;
      mk_now[c] = 0;
      ack[c] = 0;
      ack_wait[c] = 0;
      halted[c] = 0;
      held[c] = -1;
      stall_left[c] = 0;
      wfi_done[c] = 0;
      cur_traps[c].delete();
      ep_traps[c].delete();
      ep_end[c].delete();
      take_ep[c].delete();
    end
    for (int p = 0; p < NumPairs; p++) begin
      front_at[p] = -1;
      front_closed[p] = 0;
      front_wait[p] = 0;
      front_bnd[p] = -1;
      front_bnd_prev[p] = -1;
      wfi_at[p] = -1;
      wfi_wait[p] = 0;
      wake[p] = 0;
      ep_a[p] = 0;
      sig_at[p] = -1;
      bad_ep[p].delete();
      committed_cnt[p] = 0;
      restore_left[p] = 0;
      fence_left[p] = 0;
      after_fence[p] = 0;
      log_inst[p] = -1;
      pend_ras[p] = -1;
      cmp[p] = '0;
      mm[p] = '0;
      refuse[p] = 0;
      wm_close[p] = 0;
      restore_done[p] = 0;
      fence_clear[p] = 0;
      prev_view[p] = '0;
    end
    for (int i = 0; i < NumIrqs; i++) pend_of_input[i] = -1;
    foreach (insts[k]) begin
      if (!insts[k].committed) insts[k].lost = 1;
    end
    irq_seen = '0;
    irq_late = '0;
  endtask

  // a core drops its untaken interrupt at halt and forgets its uncommitted epochs
  task automatic core_rollback(int p);
    for (int r = 0; r < 2; r++) begin
      int c = 2 * p + r;
      held[c] = -1;
      wfi_done[c] = 0;
      cur_traps[c].delete();
      ep_traps[c].delete();
      ep_end[c].delete();
    end
  endtask

  // one core step at the clock edge
  task automatic core_step(int c);
    int p = c / 2;
    int r = c % 2;
    longint lim = lim_of(c);
    int n;
    mk[c] = 0;
    if (halted[c]) begin
      if (ack_wait[c] > 0) ack_wait[c]--;
      else ack[c] = 1;
      return;
    end
    if (halt[p]) begin
      halted[c] = 1;
      ack_wait[c] = 1 + rnd() % 5;
      held[c] = -1;
      return;
    end

    // epoch end at the limit
    if (cnt[c] == lim && !mk_sent[c]) begin
      int e = int'(core_epoch[c]);
      mk[c] = 1;
      mk_sent[c] = 1;
      mk_now[c] = 1;
      ep_traps[c][e] = cur_traps[c];
      ep_end[c][e] = cnt[c];
      cur_traps[c].delete();
      if (r == Chk && !directed && chance(upset_rate)) bad_ep[p][e] = 1;
      if (directed && p == 0 && r == Chk && cnt[c] < 12)
        $display("cycle %0d: checker marker at %0d, epoch %0d, traps %0d, hold cycles %0d",
                 cycle, cnt[c], e, ep_traps[c][e].size(), n_holds);
      for (int k = 0; k < directed_bad_end[p].size(); k++) begin
        if (r == Chk && directed_bad_end[p][k] == cnt[c]) begin
          bad_ep[p][e] = 1;
          directed_bad_end[p].delete(k);
          break;
        end
      end
      return;
    end
    // the limit read in the marker cycle is still the ended epoch's (K4). It is skipped by
    // cycle and not by value, because after an early end at wfi the next epoch can have the
    // same limit.
    if (mk_now[c]) begin
      mk_now[c] = 0;
      return;
    end
    if (mk_sent[c] && lim > cnt[c]) mk_sent[c] = 0;
    if (mk_sent[c]) return;

    // waiting in wfi under a close request ends the epoch early (K4, K11)
    if (is_wfi(p, cnt[c]) && !wfi_done[c] && close_req[p] &&
        !(held[c] >= 0 && insts[held[c]].count == cnt[c])) begin
      int e = int'(core_epoch[c]);
      mk[c] = 1;
      mk_sent[c] = 1;
      mk_now[c] = 1;
      ep_traps[c][e] = cur_traps[c];
      ep_end[c][e] = cnt[c];
      cur_traps[c].delete();
      n_wfi_ends++;
      return;
    end

    if (r == Chk && p == 0 && directed && cnt[c] == chk_stall_at) begin
      chk_stall_at = -1;
      stall_left[c] = 400;
    end
    if (stall_left[c] > 0) begin
      stall_left[c]--;
      n = 0;
    end else begin
      n = rnd() % (speed[c] + 1);
    end

    // take a held interrupt below the limit, then retire
    for (int k = 0; k <= n; k++) begin
      if (held[c] >= 0 && insts[held[c]].count == cnt[c] && cnt[c] < lim) begin
        cur_traps[c].push_back(held[c]);
        wfi_done[c] = 1;
        take_ep[c][held[c]] = int'(core_epoch[c]);
        held[c] = -1;
      end
      if (k == n || cnt[c] >= lim) break;
      if (r == Main && front_at[p] < cnt[c] && directed && directed_fronts[p].size() > 0 &&
          directed_fronts[p][0] == cnt[c]) begin
        front_at[p] = directed_fronts[p].pop_front();
        front_closed[p] = 0;
        front_wait[p] = 0;
      end
      if (front_at[p] == cnt[c]) begin
        if (r == Main) begin
          if (!front_closed[p]) break;
        end else if (cnt[2*p] <= cnt[c]) begin
          break;
        end
      end
      if (held[c] >= 0 && insts[held[c]].count == cnt[c]) break;
      if (is_wfi(p, cnt[c]) && !wfi_done[c]) break;
      cnt[c]++;
      wfi_done[c] = 0;
    end
  endtask

  // delivery to both cores of a pair, checked against the reference
  task automatic check_delivery(int p);
    int inst;
    bit replay;
    longint dcount = longint'(irq_count[p]);
    replay = restart[p];
    if (replay) begin
      n_replays++;
      if (log_inst[p] < 0) begin
        fail($sformatf("pair %0d: delivery at restart with an empty log", p));
        return;
      end
      inst = log_inst[p];
      if (insts[inst].id != int'(irq_id[p]) || insts[inst].count != dcount)
        fail($sformatf("pair %0d: replay of id %0d at %0d, logged id %0d at %0d", p,
                       irq_id[p], dcount, insts[inst].id, insts[inst].count));
    end else begin
      int best;
      n_deliveries++;
      if (log_inst[p] >= 0) begin
        fail($sformatf("pair %0d: delivery while the log holds id %0d", p,
                       insts[log_inst[p]].id));
        return;
      end
      if (!prev_view[p].running)
        fail($sformatf("pair %0d: delivery to a pair that is not running", p));
      if (cnt[2*p] != longint'(prev_view[p].boundary) &&
          cnt[2*p+1] != longint'(prev_view[p].boundary) &&
          prev_retired[2*p] != longint'(prev_view[p].boundary) &&
          prev_retired[2*p+1] != longint'(prev_view[p].boundary) &&
          prev2_retired[2*p] != longint'(prev_view[p].boundary) &&
          prev2_retired[2*p+1] != longint'(prev_view[p].boundary))
        fail($sformatf("pair %0d: delivery before either core reached boundary %0d", p,
                       prev_view[p].boundary));
      if (prev_view[p].front || front_bnd_prev[p] == longint'(prev_view[p].boundary)) begin
        if (dcount != longint'(prev_view[p].boundary) + 1) begin
          fail($sformatf("pair %0d: front-closed boundary %0d, delivered at %0d", p,
                         prev_view[p].boundary, dcount));
          $display("  view front %0d closed %0d commit_count %0d, wfi %0d, front %0d, counts %0d %0d",
                   prev_view[p].front, prev_view[p].closed, prev_view[p].commit_count, wfi_at[p],
                   front_at[p], prev_retired[2*p], prev_retired[2*p+1]);
        end
        n_front_deliveries++;
      end else if (dcount != longint'(prev_view[p].boundary)) begin
        fail($sformatf("pair %0d: boundary %0d, delivered at %0d", p, prev_view[p].boundary,
                       dcount));
      end

      // the delivered interrupt is pending, and none of higher priority has waited long
      inst = -1;
      best = NumIrqs;
      if (int'(irq_id[p]) == RasId && pend_ras[p] >= 0) inst = pend_ras[p];
      else if (pend_of_input[irq_id[p]] >= 0 && insts[pend_of_input[irq_id[p]]].pair == p)
        inst = pend_of_input[irq_id[p]];
      if (inst < 0) begin
        fail($sformatf("pair %0d: delivered id %0d is not pending", p, irq_id[p]));
        return;
      end
      if (pend_ras[p] >= 0 && pend_ras[p] != inst &&
          insts[pend_ras[p]].arrived + PendSlack < cycle)
        fail($sformatf("pair %0d: id %0d delivered ahead of the ras interrupt", p, irq_id[p]));
      for (int i = 0; i < int'(irq_id[p]) && inst != pend_ras[p]; i++) begin
        int o = pend_of_input[i];
        if (o >= 0 && o != inst && insts[o].pair == p && insts[o].arrived + PendSlack < cycle)
          fail($sformatf("pair %0d: id %0d delivered ahead of id %0d", p, irq_id[p], i));
      end
      // an edge in the cycle of the take is a new interrupt, not a merge
      if (pend_ras[p] == inst) begin
        pend_ras[p] = -1;
        if (ras_merged_at[p] == cycle - 1) pend_ras[p] = new_inst(RasId, p);
      end else begin
        pend_of_input[irq_id[p]] = -1;
        if (merged_at[irq_id[p]] == cycle - 1) begin
          pend_of_input[irq_id[p]] = new_inst(int'(irq_id[p]), int'(route_at_merge[irq_id[p]]));
        end
      end
      insts[inst].delivered = 1;
      insts[inst].delivered_at = cycle;
      insts[inst].count = dcount;
      log_inst[p] = inst;
      // a refused store at the delivered count, with the checker held back (rule Q6)
      if (!directed && front_at[p] < 0 && is_store(p, dcount) && chance(300)) begin
        front_at[p] = dcount;
        front_closed[p] = 0;
        front_wait[p] = 0;
        stall_left[2*p+1] = rnd() % 40;
      end
    end

    // both cores: one untaken interrupt at most, never behind their counts
    for (int r = 0; r < 2; r++) begin
      int c = 2 * p + r;
      if (held[c] >= 0) fail($sformatf("core %0d: second untaken interrupt", c));
      if (!replay && cnt[c] > dcount)
        fail($sformatf("core %0d: delivered at %0d behind its count %0d", c, dcount, cnt[c]));
      held[c] = inst;
    end
  endtask

  // commit of epoch e of pair p
  task automatic on_commit(int p, int e);
    int main_c = 2 * p;
    longint endc;
    if (!ep_end[main_c].exists(e)) begin
      fail($sformatf("pair %0d: commit of epoch %0d without its marker", p, e));
      return;
    end
    endc = ep_end[main_c][e];
    for (int k = 0; k < ep_traps[main_c][e].size(); k++) begin
      int inst = ep_traps[main_c][e][k];
      if (insts[inst].committed) fail($sformatf("pair %0d: interrupt taken twice", p));
      insts[inst].committed = 1;
      if (log_inst[p] == inst) begin
        log_inst[p] = -1;
        n_commit_drops++;
      end
    end
    committed_cnt[p] = endc;
    for (int r = 0; r < 2; r++) begin
      ep_traps[2*p+r].delete(e);
      ep_end[2*p+r].delete(e);
    end
    bad_ep[p].delete(e);
    ep_a[p] = (e + 1) % 16;
  endtask

  // checkpoint signatures: equal when both cores took the same interrupts in the epoch
  task automatic drive_sig(int p);
    int e = ep_a[p];
    bit both = ep_end[2*p].exists(e) && ep_end[2*p+1].exists(e);
    cmp_status_t status;
    status = '0;
    if (!both) begin
      sig_at[p] = -1;
    end else begin
      if (sig_at[p] < 0) sig_at[p] = cycle + SigDelay;
      if (cycle >= sig_at[p]) begin
        bit same = ep_traps[2*p][e] == ep_traps[2*p+1][e];
        if (!same && !bad_ep[p].exists(e) && !sig_told[p])
          fail($sformatf("pair %0d: checkpoints of epoch %0d differ in their interrupts", p, e));
        sig_told[p] = !same;
        status.sig_valid = 1'b1;
        status.sig_epoch = epoch_t'(e);
        status.sig_equal = same && !bad_ep[p].exists(e);
      end
    end
    cmp[p] <= status;
  endtask

  // reference pending state from the inputs
  function automatic int new_inst(int id, int pair);
    inst_t n;
    n.id = id;
    n.pair = pair;
    n.arrived = cycle;
    n.delivered = 0;
    n.delivered_at = -1;
    n.count = -1;
    n.committed = 0;
    n.lost = 0;
    insts.push_back(n);
    return insts.size() - 1;
  endfunction

  // the block registers its inputs, so an edge acts a cycle after the input shows it
  task automatic sample_inputs();
    for (int i = 0; i < NumIrqs; i++) begin
      if (irq_late[i] && !irq_seen[i] && route[i].en) begin
        edge_at[i] = cycle;
        if (pend_of_input[i] >= 0) begin
          merged_at[i] = cycle;
          route_at_merge[i] = route[i].pair;
        end else begin
          pend_of_input[i] = new_inst(i, int'(route[i].pair));
        end
      end
    end
    irq_seen = irq_late;
    irq_late = irq;
    if (ras_irq) begin
      int rp = int'(ras_pair);
      if (pend_ras[rp] >= 0) ras_merged_at[rp] = cycle;
      else pend_ras[rp] = new_inst(RasId, rp);
    end
  endtask

  // ecc expectations of an injection
  task automatic arm_injection();
    int pos;
    int pos2;
    inj.arm = 1'b1;
    inj.target = InjIrqLog;
    inj.pair = pair_t'(rnd() % NumPairs);
    inj.core = 1'b0;
    inj.double_bit = chance(400);
    inj.bit_pos = 7'(rnd() % 128);
    pos = (int'(inj.bit_pos) >= LogBits) ? int'(inj.bit_pos) - LogBits : int'(inj.bit_pos);
    pos2 = (pos == LogBits - 1) ? 0 : pos + 1;
    inj_double = inj.double_bit && ((pos < EccCodeW) == (pos2 < EccCodeW));
    // flips on both sides of the end of a word are a corrected error in each word, reported
    // together as the count word's with one more corrected error
    inj_both = inj.double_bit && !inj_double;
    inj_word = (inj_both || pos < EccCodeW) ? 0 : 1;
    inj_pair = int'(inj.pair);
  endtask

  // fields of an interrupt log report
  task automatic check_log_report(err_evt_t evt, int pair, int word, bit corrected, bit multi,
                                  int extra);
    addr_t addr;
    addr = addr_t'(word);
    addr[AddrW-1] = 1'b1;
    if (evt.kind != ErrIoLogEcc || int'(evt.pair) != pair || evt.addr != addr ||
        evt.corrected != corrected || evt.multi != multi || int'(evt.corr_extra) != extra ||
        evt.syndrome == '0)
      fail($sformatf(
           "log report kind %s pair %0d addr 0x%0h corrected %0b multi %0b extra %0d syndrome 0x%0h, expected pair %0d word %0d corrected %0b multi %0b extra %0d",
           evt.kind.name(), evt.pair, evt.addr, evt.corrected, evt.multi, evt.corr_extra,
           evt.syndrome, pair, word, corrected, multi, extra));
  endtask

  // one clock of the environment and the checks
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // reset-quiet outputs are checked in the reset task; here the pair-level checks
      for (int p = 0; p < NumPairs; p++) begin
        if (irq_valid[p] && !prev_view[p].running && !restart[p])
          fail($sformatf("pair %0d: delivery while not running", p));
        if (restart[p]) begin
          core_rollback(p);
          for (int r = 0; r < 2; r++) begin
            automatic int c = 2 * p + r;
            halted[c] = 0;
            ack[c] = 0;
            mk_sent[c] = 0;
            mk_now[c] = 0;
            cnt[c] = after_fence[p] ? 0 : committed_cnt[p];
          end
          if (after_fence[p]) committed_cnt[p] = 0;
          after_fence[p] = 0;
          if (log_inst[p] >= 0 && !irq_valid[p])
            fail($sformatf("pair %0d: restart without the logged interrupt", p));
        end
        if (irq_valid[p] && halt[p]) n_halt_deliveries++;
        if (irq_valid[p]) check_delivery(p);
        if (commit[p]) on_commit(p, int'(commit_epoch[p]));
        if (discard[p]) begin
          n_rollbacks++;
          core_rollback(p);
          bad_ep[p].delete();
          sig_at[p] = -1;
          // the replay meets a refused store again unless the epoch was already closed in front
          // of it, since the restored limit then puts it first in its epoch as the close did
          if (directed && front_at[p] >= 0 && !front_closed[p])
            directed_fronts[p].push_front(front_at[p]);
          front_at[p] = -1;
          front_closed[p] = 0;
        end
        if (fatal[p] && !log_directed) begin
          n_fatal++;
          if (!(inj_expect && inj_double && inj_pair == p) && inj_wait == 0)
            fail($sformatf("pair %0d: fatal without an uncorrectable injection", p));
        end
        if (fenced[p] && fence_left[p] == 0) begin
          n_fence++;
          fence_left[p] = 100 + rnd() % 100;
          if (log_inst[p] >= 0) begin
            insts[log_inst[p]].lost = 1;
            log_inst[p] = -1;
          end
          core_rollback(p);
          bad_ep[p].delete();
          sig_at[p] = -1;
        end
      end

      // closes in front as the epoch unit reports them; the end keeps that property until it
      // moves or commits, also across a rollback (Q2), and the checker must have taken an
      // interrupt delivered at that count (Q6)
      for (int p = 0; p < NumPairs; p++) begin
        bit front_event;
        front_event = view[p].front && view[p].running &&
            !(prev_view[p].front && prev_view[p].boundary == view[p].boundary);
        front_bnd_prev[p] = front_bnd[p];
        if (commit[p] || fenced[p] || view[p].boundary != prev_view[p].boundary) front_bnd[p] = -1;
        if (view[p].front) front_bnd[p] = longint'(view[p].boundary);
        if (front_event) begin
          if (front_at[p] == longint'(view[p].boundary)) front_closed[p] = 1;
          if (held[2*p+1] >= 0 && insts[held[2*p+1]].count == longint'(view[p].boundary) &&
              cnt[2*p] == longint'(view[p].boundary))
            fail($sformatf("pair %0d: closed in front at %0d before the checker's take", p,
                           view[p].boundary));
        end
        if (front_hold[p] && refuse[p]) n_holds++;
      end

      // ecc events
      if (ecc.valid && log_directed) begin
        log_events.push_back(ecc);
      end else if (ecc.valid) begin
        if (ecc.kind != ErrIoLogEcc || int'(ecc.pair) != inj_pair || !inj_expect)
          fail("unexpected interrupt log ecc event");
        else if (ecc.corrected == inj_double)
          fail("interrupt log ecc event of the wrong severity");
        else begin
          check_log_report(ecc, inj_pair, inj_word, !inj_double, inj_both, inj_both ? 1 : 0);
          if (ecc.corrected) n_corrected++;
          if (inj_both) n_two_words++;
        end
        inj_expect = 0;
      end
      if (inj_done && !log_directed) begin
        inj.arm <= 1'b0;
        inj_expect = 1;
        inj_wait = 8;
      end else if (inj_wait > 0) begin
        inj_wait--;
        if (inj_wait == 0 && inj_expect) begin
          inj_expect = 0;
          fail($sformatf("pair %0d: no ecc event after the injection", inj_pair));
        end
      end

      // cores, then the environment of each pair
      sample_inputs();
      for (int c = 0; c < NumCores; c++) begin
        prev2_retired[c] = prev_retired[c];
        prev_retired[c] = cnt[c];
        prev_limit[c] = lim_of(c);
        core_step(c);
        cnt_q[c] <= count_t'(cnt[c]);
        mk_q[c] <= mk[c];
        ack_q[c] <= ack[c];
      end
      for (int p = 0; p < NumPairs; p++) begin
        // a mismatch in the cycle a core reaches the boundary meets a delivery decided there
        mm[p] <= '0;
        if (!directed && traffic && upset_rate > 0 && !halt[p] &&
            (cnt[2*p] == longint'(view[p].boundary) || cnt[2*p+1] == longint'(view[p].boundary))
            && chance(20)) begin
          mm[p].valid <= 1'b1;
          mm[p].kind  <= ErrMmData;
        end
        prev_view[p] = view[p];
        drive_sig(p);
        restore_done[p] <= 1'b0;
        if (restore_start[p]) restore_left[p] = RestoreCycles;
        else if (restore_left[p] > 0) begin
          restore_left[p]--;
          if (restore_left[p] == 0) restore_done[p] <= 1'b1;
        end
        fence_clear[p] <= 1'b0;
        if (fenced[p] && fence_left[p] > 0) begin
          fence_left[p]--;
          if (fence_left[p] == 0) begin
            fence_clear[p] <= 1'b1;
            after_fence[p] = 1;
            ep_a[p] = 0;
          end
        end
        if (!fenced[p]) fence_left[p] = 0;

        // refused write in front of the main core
        if (front_at[p] < 0 && !halt[p]) begin
          if (directed && directed_fronts[p].size() > 0) begin
            if (directed_fronts[p][0] >= cnt[2*p]) begin
              front_at[p] = directed_fronts[p].pop_front();
              front_closed[p] = 0;
              front_wait[p] = 0;
            end
          end else if (!directed && chance(front_rate)) begin
            // the checker cannot pass a write the main core has not placed
            front_at[p] = ((cnt[2*p] > cnt[2*p+1]) ? cnt[2*p] : cnt[2*p+1]) + 1 + rnd() % 8;
            if (!is_store(p, front_at[p])) front_at[p] = -1;
            front_closed[p] = 0;
            front_wait[p] = 0;
          end
        end
        refuse[p] <= 1'b0;
        if (front_at[p] >= 0) begin
          if (cnt[2*p] > front_at[p]) begin
            front_at[p] = -1;
          end else if (cnt[2*p] == front_at[p] && !front_closed[p]) begin
            refuse[p] <= 1'b1;
            front_wait[p]++;
            // a refusal that cannot close (at the first instruction of the epoch or at its
            // end) is served once lines drain
            if (front_wait[p] > (directed ? 5000 : 200)) front_closed[p] = 1;
          end
        end
        wm_close[p] <= traffic && chance(wm_rate);

        // both cores wait at a wfi until an interrupt is taken there; the ras interrupt wakes
        // them when nothing else is pending
        if (cnt[2*p] == cnt[2*p+1] && is_wfi(p, cnt[2*p]) && !wfi_done[2*p] &&
            !wfi_done[2*p+1] && !halt[p]) begin
          if (wfi_at[p] != cnt[2*p]) begin
            wfi_at[p] = cnt[2*p];
            wfi_wait[p] = 0;
          end
          wfi_wait[p]++;
          if (wfi_wait[p] == 30) wake[p] = 1;
          if (wfi_wait[p] == 20000) fail($sformatf("pair %0d: never woken from wfi", p));
        end else if (wfi_at[p] >= 0 && cnt[2*p] > wfi_at[p] && cnt[2*p+1] > wfi_at[p]) begin
          wfi_at[p] = -1;
          n_wfi_wakes++;
        end
      end
    end
  end

  // random traffic on the inputs
  always @(negedge clk) begin
    bit woke;
    woke = 0;
    ras_irq <= 1'b0;
    if (rst_n) begin
      for (int p = 0; p < NumPairs; p++) begin
        if (wake[p] && !woke) begin
          wake[p] = 0;
          woke = 1;
          ras_irq <= 1'b1;
          ras_pair <= pair_t'(p);
        end
      end
    end
    if (rst_n && traffic) begin
      for (int i = 0; i < NumIrqs; i++) begin
        if ((rnd() % 100000) < arrive_rate) irq[i] <= !irq[i];
        else if (burst && chance(100)) irq[i] <= 1'b1;
        if (chance(1)) begin
          route[i].en <= chance(850);
          route[i].pair <= pair_t'(rnd() % NumPairs);
        end
      end
      if (!woke && (rnd() % 100000) < arrive_rate / 4) begin
        ras_irq  <= 1'b1;
        ras_pair <= pair_t'(rnd() % NumPairs);
      end
    end
  end

  // reset in the middle of traffic: outputs are quiet, and an edge in the first cycle after
  // the release is taken
  task automatic reset_pulse(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    n_resets++;
    // the cores are reset with the block, so their counts are 0 from the first reset cycle
    reset_models();
    repeat (cycles) begin
      @(negedge clk);
      if (irq_valid != '0 || irq_close != '0 || front_hold != '0 || fatal != '0 || ecc.valid ||
          inj_done)
        fail("output active during reset");
    end
    inj.arm = 1'b0;
    inj_expect = 0;
    inj_wait = 0;
    // input 0 rises with the release, routed to pair 0
    route[0].en = 1'b1;
    route[0].pair = '0;
    irq[0] = 1'b1;
    rst_n = 1'b1;
  endtask

  // the first-cycle edge must be delivered to pair 0 like any other
  task automatic check_first_cycle();
    int inst = pend_of_input[0];
    if (inst < 0 || insts[inst].arrived != cycle) fail("edge in the first cycle after reset lost");
    else n_first_cycle++;
  endtask

  task automatic run_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // wait for every pending and logged interrupt of the enabled pairs to commit
  task automatic drain();
    int left = DrainLimit;
    traffic = 0;
    @(negedge clk);
    irq = '0;
    for (int p = 0; p < NumPairs; p++) cfg[p].enable = 1'b1;
    while (left > 0) begin
      bit busy = 0;
      @(posedge clk);
      left--;
      for (int p = 0; p < NumPairs; p++) begin
        if (pend_ras[p] >= 0 || log_inst[p] >= 0 || fenced[p] || halt[p]) busy = 1;
      end
      for (int i = 0; i < NumIrqs; i++) if (pend_of_input[i] >= 0) busy = 1;
      if (!busy) break;
    end
    if (left == 0) fail("pending or logged interrupts left after the drain");
  endtask

  // pending interrupts of a running pair are delivered within a bound
  always @(posedge clk) begin
    if (rst_n) begin
      foreach (insts[k]) begin
        if (!insts[k].delivered && !insts[k].lost && view[insts[k].pair].running &&
            insts[k].arrived + PendAgeLimit < cycle && k % 16 == cycle % 16) begin
          automatic int p = insts[k].pair;
          fail($sformatf("id %0d pending for pair %0d since cycle %0d", insts[k].id,
                         insts[k].pair, insts[k].arrived));
          $display("  view run %0d closed %0d front %0d bnd %0d commit_count %0d", view[p].running,
                   view[p].closed, view[p].front, view[p].boundary, view[p].commit_count);
          $display("  main %0d lim %0d chk %0d lim %0d log %0d halt %0d fenced %0d close %0d",
                   cnt[2*p], lim_of(2*p), cnt[2*p+1], lim_of(2*p+1), log_inst[p], halt[p],
                   fenced[p], irq_close[p]);
          $display("  cand %0d halted %0d %0d mk_sent %0d %0d front %0d closed %0d wait %0d en %0d",
                   dut.cand_valid_q[p], halted[2*p], halted[2*p+1], mk_sent[2*p], mk_sent[2*p+1],
                   front_at[p], front_closed[p], front_wait[p], cfg[p].enable);
          if (log_inst[p] >= 0)
            $display("  logged id %0d count %0d held main %0d chk %0d", insts[log_inst[p]].id,
                     insts[log_inst[p]].count, held[2*p], held[2*p+1]);
        end
      end
    end
  end

  task automatic final_checks();
    int taken = 0;
    int lost = 0;
    foreach (insts[k]) begin
      if (insts[k].committed) taken++;
      else if (insts[k].lost) lost++;
      else
        fail($sformatf("id %0d of pair %0d arrived at %0d never committed", insts[k].id,
                       insts[k].pair, insts[k].arrived));
    end
    $display("interrupts %0d: committed %0d, lost to reset or fence %0d", insts.size(), taken,
             lost);
  endtask

  task automatic setup(int budget_max);
    for (int p = 0; p < NumPairs; p++) begin
      cfg[p] = '0;
      cfg[p].enable = 1'b1;
      cfg[p].budget = BudgetW'(2 + rnd() % budget_max);
    end
    for (int c = 0; c < NumCores; c++) speed[c] = 1 + rnd() % 2;
  endtask

  // counterexample traces of the commit and replay model, pair 0 with a budget of 2
  task automatic directed_trace(bit stall_checker, longint bad_ends[$]);
    directed = 1;
    traffic = 0;
    @(negedge clk);
    rst_n = 1'b0;
    irq = '0;
    route = '0;
    route[5].en = 1'b1;
    setup(1);
    for (int p = 0; p < NumPairs; p++) cfg[p].budget = BudgetW'(2);
    reset_models();
    directed_fronts[0] = '{1, 2};
    directed_bad_end[0] = bad_ends;
    @(negedge clk);
    rst_n = 1'b1;
    // the interrupt is raised in the first epoch after the reset state, before count 1
    while (lim_of(0) == 0) @(negedge clk);
    irq[5] = 1'b1;
    chk_stall_at = stall_checker ? 1 : -1;
    run_cycles(3000);
    if (insts.size() != 1 || !insts[0].committed || insts[0].count != 2)
      fail($sformatf("trace: interrupt not taken once at count 2 (%0d instances, count %0d)",
                     insts.size(), insts.size() > 0 ? insts[0].count : -1));
    $display("trace: delivered at %0d, replays %0d, rollbacks %0d", insts[0].count, n_replays,
             n_rollbacks);
    directed = 0;
  endtask

  // a second edge of one input around the decision that takes its first interrupt, on pair 0.
  // Probes with a single edge find a start of the first edge with room before its decision. Every
  // trial then starts from the same reset and random state, so its decision falls the same number
  // of cycles after the first edge, and the second edge acts at the offset from the decision,
  // routed to the given pair.
  localparam int EdgeId = 9;
  localparam int EdgeGapMin = 4;
  logic   [63:0] edge_rng;
  int            edge_delay;
  longint        edge_gap;

  function automatic bit all_committed();
    foreach (insts[k]) if (!insts[k].committed) return 0;
    return 1;
  endfunction

  // configuration of a directed case, epochs of two instructions and empty models
  task automatic directed_setup();
    setup(1);
    for (int p = 0; p < NumPairs; p++) begin
      cfg[p].budget = BudgetW'(2);
      directed_fronts[p].delete();
      directed_bad_end[p].delete();
    end
    reset_models();
    insts.delete();
  endtask

  task automatic edge_trial(bit probe, int offset, int second_pair);
    longint first_at;
    longint decide;
    int left;
    int expected;
    directed = 1;
    traffic = 0;
    chk_stall_at = -1;
    @(negedge clk);
    rst_n = 1'b0;
    irq = '0;
    route = '0;
    route[EdgeId].en = 1'b1;
    rng = edge_rng;
    directed_setup();
    @(negedge clk);
    rst_n = 1'b1;

    // first edge in the first epoch, then the input falls, and the route may move once the edge
    // has acted. An input set in a cycle is sampled at its end and acts in the next cycle.
    while (lim_of(0) == 0) @(negedge clk);
    repeat (edge_delay) @(negedge clk);
    irq[EdgeId] = 1'b1;
    first_at = cycle + 2;
    @(negedge clk);
    irq[EdgeId] = 1'b0;
    while (cycle < first_at) @(negedge clk);
    if (edge_at[EdgeId] != first_at)
      fail($sformatf("edge case: first edge acted at %0d, not at %0d", edge_at[EdgeId], first_at));
    route[EdgeId].pair = pair_t'(second_pair);

    if (probe) begin
      left = 4000;
      while (left > 0 && !(insts.size() > 0 && insts[0].delivered)) begin
        @(negedge clk);
        left--;
      end
      if (left == 0) begin
        fail("edge case: no delivery in the probe");
        return;
      end
      edge_gap = insts[0].delivered_at - 1 - first_at;
    end
    decide = first_at + edge_gap;
    if (!probe) begin
      while (cycle < decide + offset - 2) @(negedge clk);
      irq[EdgeId] = 1'b1;
    end

    // before the decision the edge is merged, from the decision cycle on it is a new interrupt
    // with the route of that edge
    expected = (probe || offset < 0) ? 1 : 2;
    left = 4000;
    while (left > 0 && !(insts.size() >= expected && all_committed())) begin
      @(negedge clk);
      left--;
    end
    if (probe) return;
    if (edge_at[EdgeId] != decide + offset)
      fail($sformatf("edge case: second edge acted at %0d, not at %0d", edge_at[EdgeId],
                     decide + offset));
    if (insts.size() != expected) begin
      fail($sformatf("edge case at offset %0d: %0d interrupts, expected %0d", offset,
                     insts.size(), expected));
    end else begin
      if (insts[0].pair != 0 || insts[0].delivered_at != decide + 1)
        fail($sformatf("edge case at offset %0d: first interrupt on pair %0d at %0d", offset,
                       insts[0].pair, insts[0].delivered_at));
      if (expected == 2 && insts[1].pair != second_pair)
        fail($sformatf("edge case at offset %0d: second interrupt for pair %0d, routed to %0d",
                       offset, insts[1].pair, second_pair));
      foreach (insts[k]) begin
        if (!insts[k].committed)
          fail($sformatf("edge case at offset %0d: interrupt %0d for pair %0d never taken", offset,
                         k, insts[k].pair));
      end
    end
    $display("edge case: offset %0d, route %0d, %0d deliveries at %0d and %0d", offset,
               second_pair, insts.size(), insts[0].delivered_at,
               insts.size() > 1 ? insts[1].delivered_at : -1);
  endtask

  task automatic edge_cases();
    logic [NumIrqs-1:0] irq_before;
    irq_route_t [NumIrqs-1:0] route_before;
    // the random state is taken after the cores' draws at this edge
    @(negedge clk);
    irq_before = irq;
    route_before = route;
    edge_rng = rng;
    edge_gap = 0;
    for (edge_delay = 0; edge_delay < 40 && edge_gap < EdgeGapMin; edge_delay++) begin
      edge_trial(1'b1, 0, 0);
      if (edge_gap >= EdgeGapMin) break;
    end
    if (edge_gap < EdgeGapMin) fail("edge case: no start with room before the decision");
    $display("edge case: first edge %0d cycles into the epoch, decision %0d cycles after it",
             edge_delay, edge_gap);
    edge_trial(1'b0, -1, 0);
    edge_trial(1'b0, 0, 0);
    edge_trial(1'b0, 1, 0);
    edge_trial(1'b0, 0, 1);
    edge_trial(1'b0, 1, 1);
    // the random part starts as it would without these trials
    @(negedge clk);
    rst_n = 1'b0;
    reset_models();
    rng = edge_rng;
    irq = irq_before;
    route = route_before;
    insts.delete();
    directed = 0;
  endtask

  // errors in both words of one log entry of the last pair. An injection that straddles the end
  // of the count word gives a corrected error in each word. One injection cannot make a word
  // uncorrectable beside a corrected one, so for those cases the injection mask is widened by
  // force for the write. Either way one report carries every error of the entry.
  localparam int LogPair = NumPairs - 1;
  localparam int LogId = 4;

  task automatic log_trial(int bit_pos, int count_flips, int id_flips);
    int left;
    int word;
    int extra;
    bit corrected;
    int fatals;
    directed = 1;
    traffic = 0;
    chk_stall_at = -1;
    log_directed = 1;
    log_events.delete();
    @(negedge clk);
    rst_n = 1'b0;
    irq = '0;
    route = '0;
    route[LogId].en = 1'b1;
    route[LogId].pair = pair_t'(LogPair);
    directed_setup();
    inj = '0;
    inj.arm = 1'b1;
    inj.target = InjIrqLog;
    inj.pair = pair_t'(LogPair);
    inj.double_bit = 1'b1;
    inj.bit_pos = 7'((bit_pos >= 0) ? bit_pos : 10);
    if (bit_pos < 0) begin
      logic [LogBits-1:0] mask;
      mask = '0;
      mask[5] = 1'b1;
      if (count_flips == 2) mask[66] = 1'b1;
      mask[EccCodeW+2] = 1'b1;
      if (id_flips == 2) mask[EccCodeW+9] = 1'b1;
      force dut.inj_mask = mask;
      force dut.inj_double = 1'b1;
    end
    @(negedge clk);
    rst_n = 1'b1;

    while (lim_of(2 * LogPair) == 0) @(negedge clk);
    irq[LogId] = 1'b1;
    left = 4000;
    while (left > 0 && !irq_valid[LogPair]) begin
      @(negedge clk);
      left--;
    end
    if (left == 0) begin
      fail("log case: no delivery");
      release dut.inj_mask;
      release dut.inj_double;
      log_directed = 0;
      directed = 0;
      return;
    end
    if (irq_id[LogPair] != irq_id_t'(LogId))
      fail($sformatf("log case: delivered id %0d, expected %0d", irq_id[LogPair], LogId));

    // exactly one report, and for a corrected entry the interrupt is still taken
    fatals = 0;
    repeat (40) begin
      @(negedge clk);
      if (fatal[LogPair]) fatals++;
      if (inj_done) inj.arm = 1'b0;
    end
    release dut.inj_mask;
    release dut.inj_double;
    if (bit_pos >= 0) begin
      word = 0;
      corrected = 1;
      extra = 1;
    end else begin
      word = (count_flips == 1 && id_flips == 2) ? 1 : 0;
      corrected = 0;
      extra = (word == 0) ? int'(id_flips == 1) : int'(count_flips == 1);
    end
    if (log_events.size() != 1)
      fail($sformatf("log case: %0d reports, expected one", log_events.size()));
    else check_log_report(log_events[0], LogPair, word, corrected, 1'b1, extra);
    if (fatals != (corrected ? 0 : 1))
      fail($sformatf("log case: %0d fatal pulses, expected %0d", fatals, corrected ? 0 : 1));
    if (corrected) begin
      left = 4000;
      while (left > 0 && !(insts.size() == 1 && all_committed())) begin
        @(negedge clk);
        left--;
      end
      if (left == 0) fail("log case: corrected interrupt never taken");
    end
    $display("log case: bit %0d, flips %0d and %0d, %0d reports, fatal %0d", bit_pos,
             count_flips, id_flips, log_events.size(), fatals);
    inj = '0;
    log_directed = 0;
    directed = 0;
  endtask

  task automatic log_cases();
    logic [63:0] rng_before;
    logic [NumIrqs-1:0] irq_before;
    irq_route_t [NumIrqs-1:0] route_before;
    rng_before = rng;
    irq_before = irq;
    route_before = route;
    // straddling the end of the count word, and the end of the entry
    log_trial(EccCodeW - 1, 0, 0);
    log_trial(LogBits - 1, 0, 0);
    // uncorrectable count word with a corrected id word, the reverse, and both uncorrectable
    log_trial(-1, 2, 1);
    log_trial(-1, 1, 2);
    log_trial(-1, 2, 2);
    @(negedge clk);
    rst_n = 1'b0;
    reset_models();
    rng = rng_before;
    irq = irq_before;
    route = route_before;
    insts.delete();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = 64'(seed) * 64'd2862933555777941757 + 64'd3037000493;
    errors = 0;
    cycle = 0;
    traffic = 0;
    chk_stall_at = -1;
    burst = 0;
    directed = 0;
    inj = '0;
    inj_expect = 0;
    inj_wait = 0;
    log_directed = 0;
    n_two_words = 0;
    irq = '0;
    route = '0;
    ras_irq = 1'b0;
    ras_pair = '0;
    rst_n = 1'b0;
    setup(64);
    reset_models();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // traces of the protocol model at unit level
    // interrupt log keyed by count: rollbacks at the epochs ending at 1 and at 2
    directed_trace(1'b0, '{1, 2, 4});
    insts.delete();
    // close in front at a delivered count: the checker is stalled, then the next epoch fails
    directed_trace(1'b1, '{4});
    insts.delete();
    // a second edge before, in and after the decision cycle of the first
    edge_cases();
    // errors in both words of a log entry
    log_cases();

    // random arrivals with rollbacks, closes in front, margin closes and injections
    @(negedge clk);
    rst_n = 1'b0;
    setup(64);
    reset_models();
    for (int i = 0; i < NumIrqs; i++) begin
      route[i].en = chance(800);
      route[i].pair = pair_t'(rnd() % NumPairs);
    end
    arrive_rate = 10 + rnd() % 40;
    front_rate = 20;
    upset_rate = 30;
    wm_rate = 3;
    wfi_rate = 4;
    @(negedge clk);
    rst_n = 1'b1;
    traffic = 1;
    for (int round = 0; round < 40; round++) begin
      run_cycles(5000);
      @(negedge clk);
      if (!inj.arm && !inj_expect && inj_wait == 0 && chance(700)) arm_injection();
      // a burst of edges on many inputs at once
      if (chance(250)) begin
        burst = 1;
        @(negedge clk);
        @(negedge clk);
        burst = 0;
        irq = '0;
      end
      if (chance(300)) begin
        automatic int p = rnd() % NumPairs;
        cfg[p].enable = 1'b0;
        run_cycles(300);
        @(negedge clk);
        cfg[p].enable = 1'b1;
      end
      if (round == 13 || round == 29) begin
        reset_pulse(2 + rnd() % 3);
        repeat (2) @(posedge clk);
        #1 check_first_cycle();
        irq[0] = 1'b0;
      end
    end
    upset_rate = 0;
    front_rate = 0;
    wfi_rate = 0;
    @(negedge clk);
    inj.arm = 1'b0;
    drain();
    final_checks();

    $display("deliveries %0d (%0d after a close in front), replays %0d, drops at commit %0d",
             n_deliveries, n_front_deliveries, n_replays, n_commit_drops);
    $display("rollbacks %0d, fences %0d, hold cycles %0d, corrected %0d, fatal %0d, resets %0d",
             n_rollbacks, n_fence, n_holds, n_corrected, n_fatal, n_resets);
    $display("early ends at wfi %0d, wakes %0d, deliveries in a halt's first cycle %0d",
             n_wfi_ends, n_wfi_wakes, n_halt_deliveries);
    $display("injections into both words of an entry %0d", n_two_words);
    if (n_deliveries < 50 || n_replays == 0 || n_front_deliveries == 0 || n_holds == 0 ||
        n_first_cycle != 2 || n_wfi_ends == 0 || n_wfi_wakes == 0)
      fail("scenario coverage too low");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #50_000_000;
    $error("watchdog");
    $finish;
  end

endmodule
