module tb_quota;
  import eb_pkg::*;

  localparam int Cycles = 60000;
  localparam int PhaseCycles = 3000;
  localparam int Watchdog = Cycles + 10000;

  logic                      clk;
  logic                      rst_n;
  pair_cfg_t  [NumPairs-1:0] cfg;
  logic       [NumPairs-1:0] active;
  logic       [NumPairs-1:0] refuse;
  refuse_e    [NumPairs-1:0] refuse_reason;
  alloc_evt_t                alloc;
  free_evt_t                 free;
  logic       [NumPairs-1:0] commit;
  epoch_t     [NumPairs-1:0] commit_epoch;
  logic       [NumPairs-1:0] discard;
  logic       [NumPairs-1:0][2:0] may_alloc;
  logic       [NumPairs-1:0][2:0] may_borrow;
  logic       [NumPairs-1:0] wm_close;
  logic       [NumPairs-1:0] reclaim_close;
  line_cnt_t  [NumPairs-1:0] lines;

  eb_quota dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .active_i       (active),
      .refuse_i       (refuse),
      .refuse_reason_i(refuse_reason),
      .alloc_i        (alloc),
      .free_i         (free),
      .commit_i       (commit),
      .commit_epoch_i (commit_epoch),
      .discard_i      (discard),
      .may_alloc_o    (may_alloc),
      .may_borrow_o   (may_borrow),
      .wm_close_o     (wm_close),
      .reclaim_close_o(reclaim_close),
      .lines_o        (lines)
  );

  initial begin
    clk           = 1'b0;
    rst_n         = 1'b0;
    refuse        = '0;
    refuse_reason = '{default: RefuseNone};
  end
  always #5 clk = ~clk;

  // reference model state, one entry a pair
  int m_open_cnt[NumPairs][2];
  int m_open_ep[NumPairs][2];
  int m_com[NumPairs];
  int m_bor[NumPairs];
  int m_act[NumPairs];
  int m_starved[NumPairs];
  // Permission by the case of the allocation in the cycle before use (none, own, another pair's):
  // the quota's outputs, and the copies the store buffer's boundary register holds.
  int m_grant[NumPairs][3];
  int m_borrow[NumPairs][3];
  int m_grant_used[NumPairs][3];
  int m_borrow_used[NumPairs][3];
  int m_alloc_last;
  int m_set_full_last;
  int m_w1_resv[NumPairs];
  int m_w1_shared[NumPairs];
  int m_w1_count[NumPairs];
  int m_w1_act[NumPairs];
  int m_wm[NumPairs];

  // epoch numbers of each pair for the stimulus
  int s_cur[NumPairs];
  int s_closing[NumPairs];
  int s_com[NumPairs];

  // a write of the pair that waits refused, and its current reason
  int s_wait[NumPairs];
  refuse_e s_reason[NumPairs];

  // coverage of the permission paths and special cases
  int cov_resv, cov_shared, cov_borrow, cov_starve, cov_reclaim_close, cov_wm;
  int cov_alloc_commit, cov_alloc_discard, cov_free_alloc, cov_inactive_free, cov_commit_discard;
  int cov_refused_shared;
  // allocations of the last shared-pool line while another pair above its reservation could
  // also allocate
  int cov_pool_race;
  int cov_full_below, cov_full_at_resv, cov_other_below, cov_gap_starved, cov_starve_borrowed;
  int cov_end_alloc, cov_end_discard, cov_end_inactive;

  int errors;
  int seed;
  int cycle;

  function automatic int m_count(int p);
    return m_com[p] + m_open_cnt[p][0] + m_open_cnt[p][1];
  endfunction

  function automatic int imin(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int imax(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // the store buffer's view: the case of the last allocation, and no borrowing in the cycle
  // after a set-full refusal
  function automatic int used_case(int p);
    return (m_alloc_last < 0) ? 0 : (m_alloc_last == p) ? 1 : 2;
  endfunction

  function automatic int eff_may(int p);
    return m_grant_used[p][used_case(p)] || (m_borrow_used[p][used_case(p)] && !m_set_full_last);
  endfunction

  function automatic int eff_bonly(int p);
    return !m_grant_used[p][used_case(p)] && m_borrow_used[p][used_case(p)] && !m_set_full_last;
  endfunction

  task automatic model_reset();
    m_alloc_last = -1;
    m_set_full_last = 0;
    for (int p = 0; p < NumPairs; p++) begin
      m_open_cnt[p] = '{0, 0};
      m_open_ep[p] = '{0, 0};
      m_com[p] = 0;
      m_bor[p] = 0;
      m_act[p] = 0;
      m_starved[p] = 0;
      m_grant[p] = '{0, 0, 0};
      m_borrow[p] = '{0, 0, 0};
      m_grant_used[p] = '{0, 0, 0};
      m_borrow_used[p] = '{0, 0, 0};
      m_w1_resv[p] = 0;
      m_w1_shared[p] = 0;
      m_w1_count[p] = 0;
      m_w1_act[p] = 0;
      m_wm[p] = 0;
      s_cur[p] = 1;
      s_closing[p] = 0;
      s_com[p] = 0;
      s_wait[p] = 0;
      s_reason[p] = RefuseNone;
    end
  endtask

  // outputs of the current cycle against the model
  task automatic check_outputs();
    int any_starved;
    any_starved = 0;
    for (int p = 0; p < NumPairs; p++) any_starved |= m_starved[p];
    for (int p = 0; p < NumPairs; p++) begin
      for (int k = 0; k < 3; k++) begin
        if (may_alloc[p][k] !== 1'(m_grant[p][k]) || may_borrow[p][k] !== 1'(m_borrow[p][k]))
        begin
          $error("cycle %0d pair %0d case %0d may_alloc %b may_borrow %b expected %0d %0d", cycle,
                 p, k, may_alloc[p][k], may_borrow[p][k], m_grant[p][k], m_borrow[p][k]);
          errors++;
        end
      end
      if (wm_close[p] !== 1'(m_wm[p])) begin
        $error("cycle %0d pair %0d wm_close %b expected %0d", cycle, p, wm_close[p], m_wm[p]);
        errors++;
      end
      if (reclaim_close[p] !== 1'(any_starved && m_bor[p] != 0)) begin
        $error("cycle %0d pair %0d reclaim_close %b expected %0d", cycle, p, reclaim_close[p],
               any_starved && m_bor[p] != 0);
        errors++;
      end
      if (int'(lines[p]) != m_count(p)) begin
        $error("cycle %0d pair %0d lines %0d expected %0d", cycle, p, lines[p], m_count(p));
        errors++;
      end
    end
  endtask

  // one clock of the model, from the inputs of this cycle
  task automatic model_step();
    int cnt[NumPairs];
    int occ[NumPairs];
    int grows[NumPairs];
    int total;
    int any_free;
    int starving;
    int n_grant[NumPairs][3];
    int n_borrow[NumPairs][3];
    int bonly[NumPairs];
    int set_full;
    int n_starved[NumPairs];
    int n_w1_resv[NumPairs];
    int n_w1_shared[NumPairs];
    int n_wm[NumPairs];
    int a_pair;

    total = 0;
    starving = 0;
    a_pair = alloc.valid ? int'(alloc.pair) : -1;
    set_full = 0;
    for (int p = 0; p < NumPairs; p++) begin
      bonly[p] = eff_bonly(p);
      if (refuse[p] && refuse_reason[p] == RefuseSetFull) set_full = 1;
    end
    if (alloc.valid && !eff_may(a_pair)) begin
      $error("cycle %0d pair %0d stimulus allocated without permission", cycle, a_pair);
      errors++;
    end
    for (int q = 0; q < NumPairs; q++) begin
      cnt[q]   = m_count(q);
      occ[q]   = (m_act[q] && cnt[q] < ResvLines) ? ResvLines : cnt[q];
      grows[q] = !m_act[q] || cnt[q] >= ResvLines;
      total += cnt[q];
    end
    any_free = (total + (alloc.valid ? 1 : 0)) < NumLines;
    if (total + (alloc.valid ? 1 : 0) > NumLines) begin
      $error("cycle %0d the pool is overdrawn: %0d lines held", cycle, total + 1);
      errors++;
    end
    if (a_pair >= 0 && cnt[a_pair] >= ResvLines) begin
      int pool;
      int rivals;
      pool = cnt[a_pair];
      rivals = 0;
      for (int q = 0; q < NumPairs; q++) begin
        if (q != a_pair) pool += occ[q];
        if (q != a_pair && eff_may(q) && cnt[q] >= ResvLines) rivals++;
      end
      if (pool == NumLines - 1 && rivals > 0) cov_pool_race++;
    end

    // starvation (Quota): a set-full refusal below the reservation starts it, and it lasts until
    // the pair allocates, holds its reservation, has its epochs discarded or is inactive
    for (int p = 0; p < NumPairs; p++) begin
      if (!m_act[p] || cnt[p] >= ResvLines || a_pair == p || discard[p]) n_starved[p] = 0;
      else if (m_starved[p]) n_starved[p] = 1;
      else n_starved[p] = refuse[p] && refuse_reason[p] == RefuseSetFull;
      if (m_starved[p] && !n_starved[p]) begin
        if (a_pair == p) cov_end_alloc++;
        else if (discard[p]) cov_end_discard++;
        else if (!m_act[p]) cov_end_inactive++;
      end
      if (m_act[p] && !m_starved[p] && refuse[p]) begin
        if (refuse_reason[p] == RefuseSetFull && cnt[p] < ResvLines) cov_full_below++;
        if (refuse_reason[p] == RefuseSetFull && cnt[p] >= ResvLines) cov_full_at_resv++;
        if (refuse_reason[p] != RefuseSetFull && cnt[p] < ResvLines) cov_other_below++;
      end
      if (m_starved[p] && !refuse[p]) cov_gap_starved++;
      // no pair borrows for an allocation made while a pair is starved
      starving |= n_starved[p];
    end

    // permission with the allocation of this cycle counted, and by case one more in the next
    // cycle, another pair's as if above its reservation
    for (int p = 0; p < NumPairs; p++) begin
      for (int k = 0; k < 3; k++) begin
        int own;
        int pool;
        int bor;
        int free_k;
        int r_ok, s_ok, b_ok;
        own  = cnt[p] + (a_pair == p ? 1 : 0) + (k == 1 ? 1 : 0);
        pool = cnt[p];
        for (int q = 0; q < NumPairs; q++) if (q != p) pool += occ[q];
        if (a_pair == p || (a_pair >= 0 && grows[a_pair])) pool += 1;
        if (k != 0) pool += 1;
        bor = m_bor[p] + ((a_pair == p && bonly[p]) ? 1 : 0) + (k == 1 ? 1 : 0);
        free_k = (total + (alloc.valid ? 1 : 0) + (k != 0 ? 1 : 0)) < NumLines;
        r_ok = own < ResvLines && free_k;
        s_ok = own < int'(cfg[p].line_limit) && pool < NumLines;
        b_ok = cfg[p].borrow_en && !starving && bor < int'(cfg[p].borrow_limit) && free_k;
        n_grant[p][k] = active[p] && (r_ok || s_ok);
        n_borrow[p][k] = active[p] && b_ok;
        if (k == 0 && m_act[p] && own >= ResvLines && own < int'(cfg[p].line_limit) && !s_ok &&
            !b_ok)
          cov_refused_shared++;
      end
    end

    // starvation and watermark capacities from the counts at the start of the cycle
    for (int p = 0; p < NumPairs; p++) begin
      int others_cnt;
      int others_occ;
      int resv_cap;
      int shared_cap;
      others_cnt = 0;
      others_occ = 0;
      for (int q = 0; q < NumPairs; q++) begin
        if (q != p) begin
          others_cnt += cnt[q];
          others_occ += occ[q];
        end
      end
      resv_cap = imax(NumLines - others_cnt, 0);
      shared_cap = imax(NumLines - others_occ, 0);
      n_w1_resv[p] = imin(resv_cap, ResvLines);
      n_w1_shared[p] = imin(shared_cap, int'(cfg[p].line_limit));
      begin
        int cap;
        int room;
        cap = imax(m_w1_resv[p], m_w1_shared[p]);
        room = imax(cap - m_w1_count[p], 0);
        n_wm[p] = m_w1_act[p] && room <= int'(cfg[p].headroom);
      end
    end

    // line counts
    for (int p = 0; p < NumPairs; p++) begin
      int hit;
      int taken;
      int dropped;
      int freed;
      int ce;
      int slot;
      hit = (a_pair == p);
      freed = free.valid && int'(free.pair) == p;
      taken = 0;
      dropped = 0;
      ce = int'(commit_epoch[p]);
      if (commit[p]) begin
        for (int s = 0; s < 2; s++) begin
          if (m_open_cnt[p][s] != 0 && m_open_ep[p][s] == ce) begin
            m_com[p] += m_open_cnt[p][s];
            m_open_cnt[p][s] = 0;
          end
        end
      end
      if (hit && !discard[p]) begin
        if (commit[p] && int'(alloc.epoch) == ce) begin
          m_com[p] += 1;
          taken = 1;
        end else begin
          slot = -1;
          for (int s = 0; s < 2; s++)
          if (slot < 0 && m_open_cnt[p][s] != 0 && m_open_ep[p][s] == int'(alloc.epoch)) slot = s;
          for (int s = 0; s < 2; s++) if (slot < 0 && m_open_cnt[p][s] == 0) slot = s;
          if (slot < 0) begin
            $error("cycle %0d pair %0d stimulus made a third open epoch", cycle, p);
            errors++;
          end else begin
            if (m_open_cnt[p][slot] == 0) m_open_ep[p][slot] = int'(alloc.epoch);
            m_open_cnt[p][slot] += 1;
            taken = 1;
          end
        end
      end
      if (discard[p]) begin
        dropped = m_open_cnt[p][0] + m_open_cnt[p][1];
        m_open_cnt[p] = '{0, 0};
      end
      if (freed) begin
        if (m_com[p] == 0) begin
          $error("cycle %0d pair %0d stimulus freed an uncommitted line", cycle, p);
          errors++;
        end
        m_com[p] -= 1;
      end
      m_bor[p] = imax(m_bor[p] + ((taken && bonly[p]) ? 1 : 0) - dropped - freed, 0);
    end

    for (int p = 0; p < NumPairs; p++) begin
      m_w1_count[p] = cnt[p];
      m_w1_act[p] = m_act[p];
      m_w1_resv[p] = n_w1_resv[p];
      m_w1_shared[p] = n_w1_shared[p];
      m_wm[p] = n_wm[p];
      m_starved[p] = n_starved[p];
      m_grant_used[p] = m_grant[p];
      m_borrow_used[p] = m_borrow[p];
      m_grant[p] = n_grant[p];
      m_borrow[p] = n_borrow[p];
      m_act[p] = active[p];
    end
    m_alloc_last = a_pair;
    m_set_full_last = set_full;
  endtask

  // stimulus of one cycle, shaped by the phase
  int ph_alloc_pct  [NumPairs];
  int ph_commit_pct;
  int ph_free_pct;
  int ph_discard_pm;
  int ph_toggle_pm;
  int ph_refuse_pm;

  task automatic new_phase(int phase);
    int kind;
    kind = phase % 5;
    for (int p = 0; p < NumPairs; p++) begin
      cfg[p].headroom = HeadroomW'($urandom_range(40, 0));
      cfg[p].borrow_en = 1'b0;
      cfg[p].borrow_limit = '0;
      ph_alloc_pct[p] = $urandom_range(90, 10);
      case (kind)
        // reservations only
        0: cfg[p].line_limit = line_cnt_t'(ResvLines);
        // shared pool in proportion to weights
        1: cfg[p].line_limit = line_cnt_t'(ResvLines / 2 + $urandom_range(ResvLines * 2, 0));
        // one pair borrows the idle reservations, then their owners wake up
        2: begin
          cfg[p].line_limit = line_cnt_t'(NumLines);
          cfg[p].borrow_en = (p == 0);
          cfg[p].borrow_limit = line_cnt_t'(NumLines);
          ph_alloc_pct[p] = (p == 0) ? 100 : 0;
        end
        // borrowing by the first pairs from idle ones
        3: begin
          cfg[p].line_limit = line_cnt_t'(ResvLines + $urandom_range(ResvLines, 0));
          cfg[p].borrow_en = (p < (NumPairs + 1) / 2) || ($urandom_range(3, 0) == 0);
          cfg[p].borrow_limit = line_cnt_t'($urandom_range(NumLines, 1));
          if (p >= (NumPairs + 1) / 2) ph_alloc_pct[p] = 60;
        end
        // anything
        default: begin
          cfg[p].line_limit = line_cnt_t'($urandom_range(NumLines, 0));
          cfg[p].borrow_en = 1'($urandom_range(1, 0));
          cfg[p].borrow_limit = line_cnt_t'($urandom_range(NumLines / 2, 0));
        end
      endcase
    end
    ph_commit_pct = $urandom_range(8, 1);
    ph_free_pct   = (kind == 2) ? 5 : $urandom_range(90, 20);
    ph_discard_pm = $urandom_range(8, 0);
    ph_toggle_pm  = (kind == 4) ? 6 : 0;
    ph_refuse_pm  = $urandom_range(30, 5);
  endtask

  function automatic refuse_e random_reason();
    int pick;
    pick = $urandom_range(7, 0);
    if (pick < 4) return RefuseSetFull;
    if (pick < 6) return RefuseSetRule;
    return RefuseQuota;
  endfunction

  task automatic drive_inputs();
    int cand[$];
    int any_starved;
    alloc = '0;
    free = '0;
    commit = '0;
    discard = '0;
    any_starved = 0;
    for (int p = 0; p < NumPairs; p++) any_starved |= m_starved[p];

    // allocation by the store buffer stand-in, only where permitted; a refused write waits until
    // its set frees a way or quota returns
    for (int p = 0; p < NumPairs; p++) begin
      if (!eff_may(p)) continue;
      if (s_wait[p]) begin
        if ($urandom_range(99, 0) < ((s_reason[p] == RefuseQuota) ? 50 : 4)) cand.push_back(p);
      end else if ($urandom_range(99, 0) < ph_alloc_pct[p]) begin
        cand.push_back(p);
      end
    end
    if (cand.size() > 0) begin
      int p;
      int e;
      p = cand[$urandom_range(cand.size()-1, 0)];
      s_wait[p] = 0;
      e = s_cur[p];
      if (s_closing[p] && $urandom_range(3, 0) == 0) e = (s_cur[p] + 15) % 16;
      alloc.valid = 1'b1;
      alloc.pair  = pair_t'(p);
      alloc.epoch = epoch_t'(e);
    end

    // commits of the closing epoch and closes of the open one
    for (int p = 0; p < NumPairs; p++) begin
      if (s_closing[p] && $urandom_range(99, 0) < ph_commit_pct) begin
        commit[p] = 1'b1;
        commit_epoch[p] = epoch_t'((s_cur[p] + 15) % 16);
        s_com[p] = (s_cur[p] + 15) % 16;
        s_closing[p] = 0;
        if (alloc.valid && int'(alloc.pair) == p && int'(alloc.epoch) == (s_cur[p] + 15) % 16)
          cov_alloc_commit++;
      end else if (!s_closing[p] && $urandom_range(99, 0) < ph_commit_pct * 2) begin
        s_closing[p] = 1;
        s_cur[p] = (s_cur[p] + 1) % 16;
        if (alloc.valid && int'(alloc.pair) == p) alloc.epoch = epoch_t'((s_cur[p] + 15) % 16);
      end else begin
        commit_epoch[p] = epoch_t'($urandom);
      end
    end

    // rollbacks drop every uncommitted epoch
    for (int p = 0; p < NumPairs; p++) begin
      if ($urandom_range(999, 0) < ph_discard_pm) begin
        discard[p] = 1'b1;
        if (alloc.valid && int'(alloc.pair) == p) cov_alloc_discard++;
        if (commit[p]) cov_commit_discard++;
        s_closing[p] = 0;
        s_cur[p] = (s_com[p] + 1) % 16;
      end
    end

    // drain frees committed lines, at most one a cycle
    if ($urandom_range(99, 0) < ph_free_pct) begin
      int fc[$];
      for (int p = 0; p < NumPairs; p++) if (m_com[p] > 0) fc.push_back(p);
      if (fc.size() > 0) begin
        free.valid = 1'b1;
        free.pair  = pair_t'(fc[$urandom_range(fc.size()-1, 0)]);
        if (alloc.valid) cov_free_alloc++;
        if (!active[free.pair]) cov_inactive_free++;
      end
    end

    // enable, and fence, which drops the open epochs, or disable, which keeps them
    for (int p = 0; p < NumPairs; p++) begin
      if ($urandom_range(999, 0) < ph_toggle_pm) begin
        active[p] = !active[p];
        if (!active[p]) s_wait[p] = 0;
        if (!active[p] && $urandom_range(1, 0) == 0) begin
          discard[p] = 1'b1;
          s_closing[p] = 0;
          s_cur[p] = (s_com[p] + 1) % 16;
        end
      end
    end

    // refused writes: a level while the write waits, low for a cycle when a change in its set,
    // quota or epochs makes the lookup run again, which can give another reason
    for (int p = 0; p < NumPairs; p++) begin
      int writes;
      writes = active[p] && ph_alloc_pct[p] > 0 && !(alloc.valid && int'(alloc.pair) == p);
      if (discard[p]) s_wait[p] = 0;
      if (!s_wait[p] && writes && $urandom_range(999, 0) < ph_refuse_pm) begin
        s_wait[p]   = 1;
        s_reason[p] = random_reason();
      end
      refuse[p] = 1'b0;
      refuse_reason[p] = RefuseNone;
      if (s_wait[p]) begin
        if ($urandom_range(9, 0) == 0) begin
          if ($urandom_range(2, 0) == 0) s_reason[p] = random_reason();
        end else begin
          refuse[p] = 1'b1;
          refuse_reason[p] = s_reason[p];
        end
      end else if (discard[p] && $urandom_range(1, 0) == 0) begin
        // the discarded write's refusal is still shown in the cycle of the discard
        refuse[p] = 1'b1;
        refuse_reason[p] = random_reason();
      end
    end

    // coverage of the permission path used
    if (alloc.valid) begin
      int p;
      p = int'(alloc.pair);
      if (eff_bonly(p)) cov_borrow++;
      else if (m_count(p) < ResvLines) cov_resv++;
      else cov_shared++;
    end
    if (any_starved) cov_starve++;
    for (int p = 0; p < NumPairs; p++) begin
      if (reclaim_close[p]) cov_reclaim_close++;
      if (wm_close[p] && active[p]) cov_wm++;
    end
  endtask

  task automatic do_reset(int hold);
    rst_n = 1'b0;
    alloc = '0;
    free = '0;
    refuse = '0;
    refuse_reason = '{default: RefuseNone};
    commit = '0;
    discard = '0;
    model_reset();
    repeat (hold) begin
      @(negedge clk);
      cycle++;
      for (int p = 0; p < NumPairs; p++) begin
        if (may_alloc[p] !== '0 || may_borrow[p] !== '0 || wm_close[p] !== 1'b0 ||
            reclaim_close[p] !== 1'b0 ||
            lines[p] !== '0) begin
          $error("cycle %0d pair %0d outputs not idle in reset", cycle, p);
          errors++;
        end
      end
    end
    rst_n = 1'b1;
  endtask

  initial begin
    int phase;
    errors = 0;
    cycle  = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    active = '0;
    commit_epoch = '0;
    for (int p = 0; p < NumPairs; p++) active[p] = 1'b1;
    new_phase(0);
    @(negedge clk);
    do_reset(3);

    phase = 0;
    while (cycle < Cycles) begin
      check_outputs();
      if (cycle % PhaseCycles == 0) begin
        phase++;
        new_phase(phase);
        for (int p = 0; p < NumPairs; p++) active[p] = 1'b1;
      end
      if (phase % 5 == 2 && cycle % PhaseCycles == PhaseCycles / 2) begin
        for (int p = 1; p < NumPairs; p++) ph_alloc_pct[p] = 80;
      end
      if (cycle == Cycles / 2) begin
        do_reset($urandom_range(4, 1));
      end
      drive_inputs();
      model_step();
      @(negedge clk);
      cycle++;
    end

    $display("quota coverage: resv %0d shared %0d borrow %0d starved %0d reclaim_close %0d wm %0d",
             cov_resv, cov_shared, cov_borrow, cov_starve, cov_reclaim_close, cov_wm);
    $display("quota coverage: alloc+commit %0d alloc+discard %0d free+alloc %0d inactive free %0d",
             cov_alloc_commit, cov_alloc_discard, cov_free_alloc, cov_inactive_free);
    $display("quota coverage: commit+discard %0d shared refused %0d", cov_commit_discard,
             cov_refused_shared);
    $display("quota coverage: set full below %0d at reservation %0d, other reason below %0d",
             cov_full_below, cov_full_at_resv, cov_other_below);
    $display("quota coverage: starved without refusal %0d, ended by alloc %0d discard %0d",
             cov_gap_starved, cov_end_alloc, cov_end_discard);
    $display("quota coverage: starvation ended by inactive %0d, last pool line raced for %0d",
             cov_end_inactive, cov_pool_race);
    if (cov_resv == 0 || cov_wm == 0 || cov_alloc_discard == 0 || cov_free_alloc == 0 ||
        cov_alloc_commit == 0 || cov_full_below == 0 || cov_full_at_resv == 0 ||
        cov_other_below == 0 || cov_gap_starved == 0 || cov_end_alloc == 0 ||
        cov_end_discard == 0 || cov_end_inactive == 0) begin
      $error("a basic path was never exercised");
      errors++;
    end
    if (NumPairs > 1 && (cov_shared == 0 || cov_borrow == 0 || cov_starve < 100 ||
                         cov_reclaim_close == 0 || cov_inactive_free == 0 ||
                         cov_refused_shared == 0 || cov_pool_race == 0)) begin
      $error("a multi-pair path was never exercised");
      errors++;
    end
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
