module tb_sbuf;

  import eb_pkg::*;

  localparam int unsigned Ways = NumWays;
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned NumPins = 2 ** MgrTrkW;

  // model line states
  localparam int StOpen = 0;
  localparam int StCommitted = 1;
  localparam int StDrained = 2;
  localparam int StGone = 3;

  typedef struct {
    int                   pair;
    int                   epoch;
    longint               laddr;
    logic [LineW-1:0]     data;
    logic [LineBytes-1:0] mask;
    int                   st;
    longint               seq;
    int                   pins;
    bit                   released;
    bit                   freeable;
    bit                   bad;
    int                   gone_at;
  } mline_t;

  typedef struct {
    addr_t addr;
    data_t data;
    strb_t strb;
  } beat_t;

  logic                        clk_i = 1'b0;
  logic                        rst_ni = 1'b0;

  // dut ports
  logic         [NumPairs-1:0] wr_valid;
  sb_wr_t       [NumPairs-1:0] wr;
  logic         [NumPairs-1:0] wr_ready;
  logic         [NumPairs-1:0] refuse;
  refuse_e      [NumPairs-1:0] refuse_reason;
  logic         [NumPairs-1:0] flush;
  logic         [NumPairs-1:0] gather_valid;
  epoch_t       [NumPairs-1:0] gather_epoch;
  logic         [NumPairs-1:0] commit;
  epoch_t       [NumPairs-1:0] commit_epoch;
  logic         [NumPairs-1:0] discard;
  logic         [NumPairs-1:0] active;
  logic         [NumPairs-1:0][2:0] may_alloc;
  logic         [NumPairs-1:0][2:0] may_borrow;
  alloc_evt_t                  alloc;
  free_evt_t                   free;
  logic                        fwd_lk_valid;
  fwd_lookup_t                 fwd_lk;
  logic                        fwd_lk_ready;
  logic                        fwd_ov_valid;
  fwd_overlay_t                fwd_ov;
  logic                        fwd_unpin_valid;
  trk_t                        fwd_unpin;
  logic         [NumPairs-1:0] drain_avail;
  drain_cand_t  [NumPairs-1:0] drain_cand;
  logic                        drain_pick_valid;
  logic                        drain_pick_fire;
  pair_t                       drain_pick;
  logic                        drain_pick_ready;
  logic                        drain_line_valid;
  drain_line_t                 drain_line;
  logic                        drain_line_ready;
  logic                        drain_free_valid;
  line_idx_t                   drain_free;
  line_cnt_t    [NumPairs-1:0] undrained;
  inj_cfg_t                    inj;
  logic                        inj_done;
  err_evt_t                    ecc;
  logic [NumPairs-1:0]         ecc_uncorr;
  logic [NumPairs-1:0]         ecc_fatal;

  // The beats wait at the port as a core's would. A beat is handed to the buffer only while the
  // port shows its line, and until then it asks for the line as the pair's head request.
  logic       [NumPairs-1:0] port_ready;
  line_addr_t [NumPairs-1:0] port_line;
  epoch_t     [NumPairs-1:0] port_epoch;
  logic       [NumPairs-1:0] port_hit;
  logic       [NumPairs-1:0] head_valid;
  sb_head_t   [NumPairs-1:0] head;
  logic       [NumPairs-1:0] perm;
  epoch_t     [NumPairs-1:0] last_epoch;

  // the port of the next cycle, as the capture unit registers it for w ready
  logic       [NumPairs-1:0] next_ready;
  line_addr_t [NumPairs-1:0] next_line;
  epoch_t     [NumPairs-1:0] next_epoch;
  logic       [NumPairs-1:0] shown_q;
  line_addr_t [NumPairs-1:0] shown_line_q;
  epoch_t     [NumPairs-1:0] shown_epoch_q;
  logic       [NumPairs-1:0] new_line_shown;
  logic       [NumPairs-1:0] perm_block_q;
  bit                        perm_drop;

  // a core may not retire in the cycle its epoch moves on, so nothing is allocated then
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPairs; p++) last_epoch[p] <= wr[p].epoch;
  end

  for (genvar p = 0; p < NumPairs; p++) begin : g_port
    assign port_hit[p] = port_ready[p] && (wr[p].addr[AddrW-1:LineOffW] == port_line[p]) &&
                         (wr[p].epoch == port_epoch[p]);
    assign wr_ready[p] = port_hit[p];
    assign head_valid[p] = wr_valid[p] && !port_hit[p];
    assign head[p] = '{addr: wr[p].addr, epoch: wr[p].epoch};
    assign perm[p] = (wr[p].epoch == last_epoch[p]) && !perm_block_q[p];
    assign new_line_shown[p] = next_ready[p] && (!port_ready[p] || (next_line[p] != port_line[p]) ||
                                                 (next_epoch[p] != port_epoch[p]));
  end

  // Permission falls in the cycle after a new line is shown, as it does when the core's retire
  // window closes, and the port must still take the line.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perm_block_q <= '0;
      shown_q <= '0;
      shown_line_q <= '0;
      shown_epoch_q <= '0;
    end else begin
      perm_block_q <= perm_drop ? new_line_shown : '0;
      shown_q <= next_ready;
      shown_line_q <= next_line;
      shown_epoch_q <= next_epoch;
    end
  end

  eb_sbuf u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .head_valid_i      (head_valid),
      .head_i            (head),
      .perm_i            (perm),
      .wr_valid_i        (wr_valid & port_hit),
      .wr_i              (wr),
      .wr_ready_o        (port_ready),
      .wr_line_o         (port_line),
      .wr_epoch_o        (port_epoch),
      .wr_ready_next_o   (next_ready),
      .wr_line_next_o    (next_line),
      .wr_epoch_next_o   (next_epoch),
      .refuse_o          (refuse),
      .refuse_reason_o   (refuse_reason),
      .flush_i           (flush),
      .gather_valid_o    (gather_valid),
      .gather_epoch_o    (gather_epoch),
      .commit_i          (commit),
      .commit_epoch_i    (commit_epoch),
      .discard_i         (discard),
      .active_i          (active),
      .may_alloc_i       (may_alloc),
      .may_borrow_i      (may_borrow),
      .alloc_o           (alloc),
      .free_o            (free),
      .fwd_lk_valid_i    (fwd_lk_valid),
      .fwd_lk_i          (fwd_lk),
      .fwd_lk_ready_o    (fwd_lk_ready),
      .fwd_ov_valid_o    (fwd_ov_valid),
      .fwd_ov_o          (fwd_ov),
      .fwd_unpin_valid_i (fwd_unpin_valid),
      .fwd_unpin_i       (fwd_unpin),
      .drain_avail_o     (drain_avail),
      .drain_cand_o      (drain_cand),
      .drain_pick_valid_i(drain_pick_fire),
      .drain_pick_i      (drain_pick),
      .drain_pick_ready_o(drain_pick_ready),
      .drain_line_valid_o(drain_line_valid),
      .drain_line_o      (drain_line),
      .drain_line_ready_i(drain_line_ready),
      .drain_free_valid_i(drain_free_valid),
      .drain_free_i      (drain_free),
      .undrained_o       (undrained),
      .lock_req_i        ('0),
      .lock_line_i       ('0),
      .lock_release_i    ('0),
      .lock_held_o       (),
      .res_set_i         ('0),
      .res_line_i        ('0),
      .res_clear_i       ('0),
      .res_valid_o       (),
      .res_line_o        (),
      .lock_defer_o      (),
      .inj_i             (inj),
      .inj_done_o        (inj_done),
      .ecc_o             (ecc),
      .ecc_uncorr_o      (ecc_uncorr),
      .ecc_fatal_o       (ecc_fatal)
  );

  always #1 clk_i = ~clk_i;

  // the pick follows the head it was chosen for
  assign drain_pick_fire = drain_pick_valid && drain_avail[drain_pick];

  // reference model state
  mline_t ml[$];
  int open_map[longint];
  int open_list[$];
  int comm_list[$];
  int freeable[NumPairs][$];
  int pin_lines[NumPins][$];
  longint commit_seq;
  int committed_cnt[NumPairs];
  int line_cnt[NumPairs];
  int open_cnt[NumPairs];

  // pair control, played by the testbench
  int cur_epoch[NumPairs];
  int last_commit[NumPairs];
  bit closing[NumPairs];
  int closing_epoch[NumPairs];
  int commit_wait[NumPairs];
  beat_t beat_q[NumPairs][$];
  bit req_marker[NumPairs];
  bit req_discard[NumPairs];
  bit req_both[NumPairs];
  int quota_limit;
  bit quota_block[NumPairs];
  // one spare pool line, so another pair's allocation denies the next cycle's
  bit pool_race;

  // traffic knobs
  bit gen_random;
  int gen_rate;
  int marker_rate;
  int discard_rate;
  bit fwd_enable;
  bit drain_enable;
  int drain_pick_rate;
  int drain_ready_rate;
  int free_delay;
  bit hot_sets;
  int stream_pct;
  longint last_laddr[NumPairs];

  // drain engine
  typedef struct {
    int          pair;
    drain_cand_t cand;
  } pick_t;
  pick_t picks[$];
  int b_line[$];
  int b_id[$];
  int b_due[$];
  int line_owner_id[NumLines];

  // fwd engine
  bit fwd_busy;
  // a lookup may be presented in the cycle of a commit; its overlay is then expected from the
  // state after that commit, which is what the set read of the next cycle sees
  bit fwd_near_commit;
  bit fwd_expect_late;
  int n_fwd_at_commit;
  int fwd_pair;
  longint fwd_laddr;
  int fwd_tag;
  logic [LineW-1:0] fwd_exp_data;
  logic [LineBytes-1:0] fwd_exp_mask;
  bit fwd_exp_bad;
  int unpin_tag[$];
  int unpin_due[$];
  bit tag_busy[NumPins];

  // injection
  bit inj_req;
  bit inj_double;
  int inj_bitpos;
  inj_target_e inj_target = InjSbuf;

  // results
  int errors;
  int cycle;
  int n_beats;
  int n_allocs;
  int n_drained;
  int n_freed;
  int n_fwd;
  int n_fwd_bytes;
  int n_refuse[4];
  int n_corrected;
  int n_uncorr_open;
  int n_uncorr_fatal;
  int n_inj;
  int n_pinned_frees;
  int n_front_refusals;
  int n_sametag_waits;
  int last_ecc_pair;
  addr_t last_ecc_addr;
  int last_ecc_kind;
  bit last_ecc_corr;
  bit last_ecc_multi;
  int last_ecc_extra;
  int ecc_events;
  int ecc_multi_events;
  int last_drained_line;
  logic [NumPairs-1:0] refuse_prev;
  int active_changed;
  logic [NumPairs-1:0] active_prev;

  int n_withdrawn;
  int n_moved_allocs;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors >= 50) $fatal(1, "TEST FAILED, stopped after %0d errors", errors);
  endfunction

  function automatic longint open_key(int pair, int epoch, longint laddr);
    return (laddr << 8) | longint'(pair << 4) | longint'(epoch);
  endfunction

  function automatic int set_of(longint laddr);
    return int'(laddr % NumSets);
  endfunction

  // ordering of a pair's open epochs, oldest first
  function automatic int epoch_age(int pair, int epoch);
    return (epoch - last_commit[pair] - 1 + 16) % 16;
  endfunction

  function automatic void model_reset();
    ml.delete();
    open_map.delete();
    open_list.delete();
    comm_list.delete();
    for (int p = 0; p < NumPairs; p++) begin
      freeable[p].delete();
      committed_cnt[p] = 0;
      line_cnt[p] = 0;
      open_cnt[p] = 0;
      cur_epoch[p] = 0;
      last_commit[p] = 15;
      closing[p] = 0;
      beat_q[p].delete();
      req_marker[p] = 0;
      req_discard[p] = 0;
      req_both[p] = 0;
      quota_block[p] = 0;
    end
    refuse_prev = '0;
    for (int t = 0; t < NumPins; t++) begin
      pin_lines[t].delete();
      tag_busy[t] = 0;
    end
    for (int l = 0; l < NumLines; l++) line_owner_id[l] = -1;
    picks.delete();
    b_line.delete();
    b_id.delete();
    b_due.delete();
    unpin_tag.delete();
    unpin_due.delete();
    fwd_busy   = 0;
    commit_seq = 0;
  endfunction

  function automatic int open_lines_in_set(int set, output bit [NumPairs-1:0] holders);
    int n;
    n = 0;
    holders = '0;
    foreach (open_list[i]) begin
      if (set_of(ml[open_list[i]].laddr) == set) begin
        n++;
        holders[ml[open_list[i]].pair] = 1'b1;
      end
    end
    return n;
  endfunction

  // every line of the set that may still occupy a way; a free report names only the pair, so a
  // line counted as freed in the last cycles may still hold its way
  function automatic int present_lines_in_set(int set);
    int n;
    n = 0;
    foreach (open_list[i]) if (set_of(ml[open_list[i]].laddr) == set) n++;
    foreach (comm_list[i]) if (set_of(ml[comm_list[i]].laddr) == set) n++;
    foreach (ml[i]) begin
      if ((ml[i].st == StGone) && ml[i].freeable && (cycle - ml[i].gone_at < 16) && (set_of(
              ml[i].laddr
          ) == set)) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic int others_needing(int pair, bit [NumPairs-1:0] holders);
    int n;
    n = 0;
    for (int q = 0; q < NumPairs; q++) begin
      if ((q != pair) && active[q] && !holders[q]) n++;
    end
    return n;
  endfunction

  function automatic void unpin_line(int id);
    ml[id].pins--;
    if ((ml[id].pins == 0) && ml[id].released && !ml[id].freeable) begin
      ml[id].freeable = 1;
      freeable[ml[id].pair].push_back(id);
    end
  endfunction

  function automatic void remove_comm(int id);
    foreach (comm_list[i]) begin
      if (comm_list[i] == id) begin
        comm_list.delete(i);
        return;
      end
    end
  endfunction

  function automatic void remove_open(int id);
    foreach (open_list[i]) begin
      if (open_list[i] == id) begin
        open_list.delete(i);
        return;
      end
    end
  endfunction

  // expected overlay: committed copies by commit order, then own open lines by epoch
  function automatic void expect_overlay(int pair, longint laddr, int tag);
    int order[$];
    fwd_exp_data = '0;
    fwd_exp_mask = '0;
    fwd_exp_bad  = 0;
    pin_lines[tag].delete();
    foreach (comm_list[i]) begin
      if (ml[comm_list[i]].laddr == laddr) order.push_back(comm_list[i]);
    end
    for (int age = 0; age < 16; age++) begin
      foreach (open_list[i]) begin
        int id;
        id = open_list[i];
        if ((ml[id].laddr == laddr) && (ml[id].pair == pair) && (epoch_age(
                pair, ml[id].epoch
            ) == age)) begin
          order.push_back(id);
        end
      end
    end
    foreach (order[k]) begin
      int id;
      id = order[k];
      for (int b = 0; b < LineBytes; b++) begin
        if (ml[id].mask[b]) begin
          fwd_exp_data[b*8+:8] = ml[id].data[b*8+:8];
          fwd_exp_mask[b] = 1'b1;
        end
      end
      if (ml[id].bad) fwd_exp_bad = 1;
      ml[id].pins++;
      pin_lines[tag].push_back(id);
    end
  endfunction

  // data for a new random beat
  function automatic beat_t random_beat(int pair, longint laddr, int beat);
    beat_t b;
    b.addr = {laddr[LineAddrW-1:0], beat[BeatIdxW-1:0], BeatOffW'(0)};
    for (int i = 0; i < DataW / 32; i++) b.data[i*32+:32] = $urandom;
    b.strb = $urandom;
    if ($urandom_range(0, 3) == 0) b.strb = '1;
    if (b.strb == '0) b.strb[0] = 1'b1;
    return b;
  endfunction

  function automatic longint random_laddr();
    longint tag;
    longint set;
    if (hot_sets && ($urandom_range(0, 3) != 0)) begin
      set = $urandom_range(0, 5);
      tag = $urandom_range(0, 3);
    end else begin
      set = $urandom_range(0, NumSets - 1);
      tag = $urandom_range(0, 63);
    end
    return (tag << SetW) | set;
  endfunction

  function automatic bit fwd_blocked_laddr(int pair, longint laddr);
    return fwd_busy && (fwd_pair == pair) && (fwd_laddr == laddr);
  endfunction

  // one clock of the testbench
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_valid <= '0;
      flush <= '0;
      commit <= '0;
      discard <= '0;
      fwd_lk_valid <= 1'b0;
      fwd_unpin_valid <= 1'b0;
      drain_pick_valid <= 1'b0;
      drain_free_valid <= 1'b0;
      drain_line_ready <= 1'b0;
      may_alloc <= '0;
      may_borrow <= '0;
      if (wr_ready != '0) fail("write accepted in reset");
      if (fwd_lk_ready) fail("fwd lookup accepted in reset");
      if (drain_pick_ready) fail("drain pick accepted in reset");
      if (alloc.valid || free.valid) fail("quota event in reset");
    end else begin
      cycle_step();
    end
  end

  // a line shown for this cycle is taken, unless the pair is discarded
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int p = 0; p < NumPairs; p++) begin
        if (shown_q[p] && !discard[p] &&
            !(port_ready[p] && (port_line[p] == shown_line_q[p]) &&
              (port_epoch[p] == shown_epoch_q[p]))) begin
          fail($sformatf("pair %0d: port withdrew line %h shown for this cycle", p, shown_line_q[p]
               ));
          n_withdrawn++;
        end
      end
    end
  end

  task automatic cycle_step();
    logic [NumPairs-1:0] wr_valid_n;
    sb_wr_t [NumPairs-1:0] wr_n;
    logic [NumPairs-1:0] flush_n;
    logic [NumPairs-1:0] commit_n;
    epoch_t [NumPairs-1:0] commit_epoch_n;
    logic [NumPairs-1:0] discard_n;
    bit accepted_new[NumPairs];
    bit epoch_event;
    epoch_event = 0;
    wr_valid_n = wr_valid;
    wr_n = wr;
    flush_n = '0;
    commit_n = '0;
    commit_epoch_n = commit_epoch;
    discard_n = '0;

    if (active != active_prev) active_changed = cycle;
    active_prev = active;

    // undrained count follows the model exactly
    for (int p = 0; p < NumPairs; p++) begin
      if (int'(undrained[p]) != committed_cnt[p]) begin
        fail($sformatf("pair %0d undrained %0d expected %0d", p, undrained[p], committed_cnt[p]));
      end
    end

    // a new line enters the model when it is allocated for the pair's waiting beat, which is
    // accepted in the same cycle or later
    for (int p = 0; p < NumPairs; p++) accepted_new[p] = 0;
    if (alloc.valid) begin
      int p;
      longint laddr;
      longint key;
      p = int'(alloc.pair);
      n_allocs++;
      laddr = longint'(wr[p].addr[AddrW-1:LineOffW]);
      key = open_key(p, int'(alloc.epoch), laddr);
      // a line shown in the cycle before a marker is allocated in the closing epoch and stays
      // empty, because the waiting beat has moved into the next epoch
      if (wr_valid[p] && (alloc.epoch != wr[p].epoch) && (alloc.epoch == last_epoch[p])) begin
        n_moved_allocs++;
      end
      if (!wr_valid[p] || ((alloc.epoch != wr[p].epoch) && (alloc.epoch != last_epoch[p])) ||
          open_map.exists(
              key
          )) begin
        fail($sformatf(
             "alloc event without a new line in the model (pair %0d line %h epoch %0d)",
             p,
             laddr,
             alloc.epoch
             ));
      end else begin
        mline_t nl;
        bit [NumPairs-1:0] holders;
        int nopen;
        nopen = open_lines_in_set(set_of(laddr), holders);
        if (((Ways - nopen) <= others_needing(p, holders)) && (cycle - active_changed > 4)) begin
          fail($sformatf("pair %0d allocated against the set rule in set %0d", p, set_of(laddr)));
        end
        nl.pair = p;
        nl.epoch = int'(alloc.epoch);
        nl.laddr = laddr;
        nl.data = '0;
        nl.mask = '0;
        nl.st = StOpen;
        nl.seq = 0;
        nl.pins = 0;
        nl.released = 0;
        nl.freeable = 0;
        nl.bad = 0;
        nl.gone_at = 0;
        ml.push_back(nl);
        open_map[key] = ml.size() - 1;
        open_list.push_back(ml.size() - 1);
        open_cnt[p]++;
        line_cnt[p]++;
        accepted_new[p] = 1;
      end
    end

    // accepted beats
    for (int p = 0; p < NumPairs; p++) begin
      if (wr_valid[p] && wr_ready[p]) begin
        longint laddr;
        longint key;
        int id;
        int beat;
        laddr = longint'(wr[p].addr[AddrW-1:LineOffW]);
        beat  = int'(wr[p].addr[LineOffW-1:BeatOffW]);
        key   = open_key(p, int'(wr[p].epoch), laddr);
        n_beats++;
        if (!open_map.exists(key)) begin
          fail($sformatf("pair %0d new line %0h without an alloc event", p, laddr));
        end else begin
          id = open_map[key];
          for (int b = 0; b < StrbW; b++) begin
            if (wr[p].strb[b]) begin
              ml[id].data[(beat*StrbW+b)*8+:8] = wr[p].data[b*8+:8];
              ml[id].mask[beat*StrbW+b] = 1'b1;
            end
          end
        end
        wr_valid_n[p] = 1'b0;
      end
    end

    // refusals are checked against the model
    for (int p = 0; p < NumPairs; p++) begin
      if (refuse[p] && !refuse_prev[p] && (cycle - active_changed > 4)) begin
        longint laddr;
        bit [NumPairs-1:0] holders;
        int nopen;
        laddr = longint'(wr[p].addr[AddrW-1:LineOffW]);
        if (open_map.exists(open_key(p, int'(wr[p].epoch), laddr))) begin
          fail($sformatf("pair %0d refused although its own open line exists", p));
        end
        nopen = open_lines_in_set(set_of(laddr), holders);
        unique case (refuse_reason[p])
          RefuseSetRule: begin
            n_refuse[1]++;
            if ((Ways - nopen) > others_needing(p, holders)) begin
              fail($sformatf("pair %0d refused by the set rule without cause", p));
            end
          end
          RefuseSetFull: begin
            n_refuse[2]++;
            if (present_lines_in_set(set_of(laddr)) < Ways) fail("set full refusal without cause");
          end
          RefuseQuota: begin
            n_refuse[3]++;
          end
          default: fail("refusal without a reason");
        endcase
      end
      if (refuse[p] && !closing[p]) req_marker[p] = 1;
    end
    refuse_prev = refuse;

    // fwd overlay
    if (fwd_ov_valid) begin
      if (!fwd_busy) fail("overlay without a lookup");
      else begin
        n_fwd++;
        if (int'(fwd_ov.tag) != fwd_tag) fail("overlay tag mismatch");
        if (fwd_ov.mask != fwd_exp_mask) begin
          fail($sformatf("overlay mask %h expected %h", fwd_ov.mask, fwd_exp_mask));
        end else if (!fwd_exp_bad) begin
          for (int b = 0; b < LineBytes; b++) begin
            if (fwd_exp_mask[b]) begin
              n_fwd_bytes++;
              if (fwd_ov.data[b*8+:8] !== fwd_exp_data[b*8+:8]) begin
                fail($sformatf(
                     "overlay byte %0d of line %0h is %h expected %h",
                     b,
                     fwd_laddr,
                     fwd_ov.data[b*8+:8],
                     fwd_exp_data[b*8+:8]
                     ));
                break;
              end
            end
          end
        end
        unpin_tag.push_back(fwd_tag);
        unpin_due.push_back(cycle + $urandom_range(0, 40));
        fwd_busy = 0;
      end
    end

    // commit and discard pulses sampled by the dut this edge
    for (int p = 0; p < NumPairs; p++) begin
      if (commit[p]) begin
        int keep[$];
        epoch_event = 1;
        foreach (open_list[i]) begin
          int id;
          id = open_list[i];
          if ((ml[id].pair == p) && (ml[id].epoch == int'(commit_epoch[p]))) begin
            ml[id].st  = StCommitted;
            ml[id].seq = commit_seq;
            comm_list.push_back(id);
            open_map.delete(open_key(p, ml[id].epoch, ml[id].laddr));
            committed_cnt[p]++;
            open_cnt[p]--;
          end else begin
            keep.push_back(id);
          end
        end
        open_list = keep;
        commit_seq++;
      end
    end
    for (int p = 0; p < NumPairs; p++) begin
      if (discard[p]) begin
        int keep[$];
        epoch_event = 1;
        foreach (open_list[i]) begin
          int id;
          id = open_list[i];
          if (ml[id].pair == p) begin
            ml[id].st = StGone;
            open_map.delete(open_key(p, ml[id].epoch, ml[id].laddr));
            open_cnt[p]--;
            line_cnt[p]--;
          end else begin
            keep.push_back(id);
          end
        end
        open_list = keep;
      end
    end

    if (fwd_expect_late) begin
      fwd_expect_late = 0;
      expect_overlay(fwd_pair, fwd_laddr, fwd_tag);
    end

    // frees reported to quota
    if (free.valid) begin
      int p;
      p = int'(free.pair);
      if (freeable[p].size() == 0) begin
        fail($sformatf("pair %0d line freed while pinned or twice", p));
      end else begin
        int id;
        id = freeable[p].pop_front();
        ml[id].st = StGone;
        ml[id].gone_at = cycle;
        remove_comm(id);
        committed_cnt[p]--;
        line_cnt[p]--;
        n_freed++;
      end
    end

    // ecc reports
    if (ecc.valid) begin
      ecc_events++;
      last_ecc_pair = int'(ecc.pair);
      last_ecc_addr = ecc.addr;
      last_ecc_kind = int'(ecc.kind);
      last_ecc_corr = ecc.corrected;
      last_ecc_multi = ecc.multi;
      last_ecc_extra = int'(ecc.corr_extra);
      n_corrected += int'(ecc.corr_extra);
      if (ecc.multi) ecc_multi_events++;
      if ((ecc.corr_extra != '0) && !ecc.multi) fail("further corrected errors without multi");
      if (ecc.corrected) begin
        n_corrected++;
        if (ecc.kind != ErrSbufEcc) fail("corrected error with a wrong kind");
      end else if (ecc.kind == ErrMmData) begin
        if (!ecc_uncorr[ecc.pair])
          fail($sformatf("uncorrected error of pair %0d not flagged", ecc.pair));
        n_uncorr_open++;
        req_discard[ecc.pair] = 1;
        mark_bad(longint'(ecc.addr[AddrW-1:LineOffW]));
      end else if (ecc.kind == ErrSbufEcc) begin
        if (!ecc_fatal[ecc.pair]) fail($sformatf("fatal error of pair %0d not flagged", ecc.pair));
        n_uncorr_fatal++;
        mark_bad(longint'(ecc.addr[AddrW-1:LineOffW]));
      end else begin
        fail("ecc event with a wrong kind");
      end
    end
    // drained lines
    if (drain_line_valid && drain_line_ready) begin
      drain_check();
    end

    // drain pick handshake
    if (drain_pick_fire && drain_pick_ready) begin
      pick_t pk;
      pk.pair = int'(drain_pick);
      pk.cand = drain_cand[drain_pick];
      picks.push_back(pk);
    end

    if (inj_done) begin
      n_inj++;
      if (!inj.arm) fail("injection without arm");
    end


    // next inputs
    // epochs: close, commit and discard
    for (int p = 0; p < NumPairs; p++) begin
      if (req_discard[p] && !fwd_busy) begin
        discard_n[p] = 1'b1;
        req_discard[p] = 0;
        closing[p] = 0;
        cur_epoch[p] = (last_commit[p] + 1) % 16;
        req_marker[p] = 0;
        wr_valid_n[p] = 1'b0;
        beat_q[p].delete();
      end else if (req_marker[p] && !closing[p]) begin
        req_marker[p] = 0;
        closing[p] = 1;
        closing_epoch[p] = cur_epoch[p];
        cur_epoch[p] = (cur_epoch[p] + 1) % 16;
        flush_n[p] = 1'b1;
        commit_wait[p] = $urandom_range(2, 12);
      end else if (closing[p] && !flush[p] && !fwd_busy) begin
        if (commit_wait[p] > 0) commit_wait[p]--;
        else if (!(gather_valid[p] && (int'(gather_epoch[p]) == closing_epoch[p]))) begin
          commit_n[p] = 1'b1;
          commit_epoch_n[p] = epoch_t'(closing_epoch[p]);
          last_commit[p] = closing_epoch[p];
          closing[p] = 0;
          // a mismatch in the commit cycle discards the open epoch only
          if (req_both[p]) begin
            req_both[p]   = 0;
            discard_n[p]  = 1'b1;
            cur_epoch[p]  = (last_commit[p] + 1) % 16;
            req_marker[p] = 0;
            wr_valid_n[p] = 1'b0;
            beat_q[p].delete();
          end
        end
      end
      if (gen_random && (discard_rate > 0) && ($urandom_range(0, discard_rate) == 0)) begin
        req_discard[p] = 1;
      end
      if (gen_random && ($urandom_range(0, marker_rate) == 0)) req_marker[p] = 1;
    end

    // writes
    for (int p = 0; p < NumPairs; p++) begin
      if (!discard_n[p] && !wr_valid_n[p]) begin
        if ((beat_q[p].size() == 0) && gen_random && ($urandom_range(0, 99) < gen_rate)) begin
          longint laddr;
          int nbeats;
          int first;
          if ((ml.size() > 0) && ($urandom_range(0, 2) == 0))
            laddr = ml[$urandom_range(0, ml.size()-1)].laddr;
          else laddr = random_laddr();
          // runs of consecutive lines for the lookahead
          if ($urandom_range(0, 99) < stream_pct) laddr = (last_laddr[p] + 1) % (longint'(1) << 20);
          last_laddr[p] = laddr;
          nbeats = $urandom_range(1, 4);
          first = $urandom_range(0, 4 - nbeats);
          for (int k = 0; k < nbeats; k++) beat_q[p].push_back(random_beat(p, laddr, first + k));
        end
        if (beat_q[p].size() > 0) begin
          beat_t b;
          b = beat_q[p][0];
          if (!fwd_blocked_laddr(p, longint'(b.addr[AddrW-1:LineOffW]))) begin
            void'(beat_q[p].pop_front());
            wr_valid_n[p] = 1'b1;
            wr_n[p].addr  = b.addr;
            wr_n[p].data  = b.data;
            wr_n[p].strb  = b.strb;
          end
        end
      end
      wr_n[p].epoch = epoch_t'(discard_n[p] ? (last_commit[p] + 1) % 16 : cur_epoch[p]);
    end

    // quota, by the case of the allocation in the cycle before use: none, own, another pair's
    for (int p = 0; p < NumPairs; p++) begin
      for (int k = 0; k < 3; k++) begin
        may_alloc[p][k] <= (line_cnt[p] + (accepted_new[p] ? 1 : 0) + ((k == 1) ? 1 : 0) <
                            quota_limit) && !quota_block[p] && !(pool_race && (k == 2));
      end
      may_borrow[p] <= '0;
      if (gen_random && ($urandom_range(0, 3000) == 0)) quota_block[p] = !quota_block[p];
    end

    // drain picks, line backpressure and write responses
    drain_pick_valid <= 1'b0;
    if (drain_pick_fire && !drain_pick_ready) begin
      drain_pick_valid <= 1'b1;
    end else if (drain_enable && (drain_avail != '0) && ($urandom_range(
            0, 99
        ) < drain_pick_rate)) begin
      int choice[$];
      for (int p = 0; p < NumPairs; p++) if (drain_avail[p]) choice.push_back(p);
      drain_pick_valid <= 1'b1;
      drain_pick <= pair_t'(choice[$urandom_range(0, choice.size()-1)]);
    end
    drain_line_ready <= drain_enable && ($urandom_range(0, 99) < drain_ready_rate);
    drain_free_valid <= 1'b0;
    for (int i = 0; i < b_due.size(); i++) begin
      if ((b_due[i] <= cycle) && !(fwd_busy && (ml[b_id[i]].laddr == fwd_laddr))) begin
        int id;
        id = b_id[i];
        drain_free_valid <= 1'b1;
        drain_free <= line_idx_t'(b_line[i]);
        ml[id].released = 1;
        if (ml[id].pins == 0) begin
          ml[id].freeable = 1;
          freeable[ml[id].pair].push_back(id);
        end else begin
          n_pinned_frees++;
        end
        b_line.delete(i);
        b_id.delete(i);
        b_due.delete(i);
        break;
      end
    end

    // fwd lookups and unpins
    fwd_lk_valid <= fwd_lk_valid && !fwd_lk_ready;
    if (fwd_enable && !fwd_busy && !fwd_lk_valid && ($urandom_range(
            0, 3
        ) == 0) && (freeable_total() == 0) && (fwd_near_commit || (commit_n == '0)) &&
            (discard_n == '0) && (flush_n == '0) && (commit == '0) && (discard == '0)) begin
      int p;
      longint laddr;
      int tag;
      bit ok;
      p = $urandom_range(0, NumPairs - 1);
      laddr = random_laddr();

      // mostly lines that hold several copies
      unique case ($urandom_range(
          0, 3
      ))
        0:
        if (open_list.size() > 0)
          laddr = ml[open_list[$urandom_range(0, open_list.size()-1)]].laddr;
        1:
        if (comm_list.size() > 0)
          laddr = ml[comm_list[$urandom_range(0, comm_list.size()-1)]].laddr;
        2: if (ml.size() > 0) laddr = ml[$urandom_range(0, ml.size()-1)].laddr;
        default: ;
      endcase
      foreach (open_list[i]) begin
        if ((ml[open_list[i]].laddr == laddr) && ($urandom_range(0, 1) == 0))
          p = ml[open_list[i]].pair;
      end
      // in the cycle of a commit, mostly another pair reads a line of the committing epoch
      if (fwd_near_commit && (commit_n != '0) && (NumPairs > 1)) begin
        foreach (open_list[i]) begin
          int id;
          id = open_list[i];
          if (commit_n[ml[id].pair] && (ml[id].epoch == int'(commit_epoch_n[ml[id].pair])) &&
              ($urandom_range(0, 1) == 0)) begin
            laddr = ml[id].laddr;
            p = (ml[id].pair + 1 + $urandom_range(0, NumPairs - 2)) % NumPairs;
          end
        end
      end
      tag = $urandom_range(0, NumPins - 1);
      ok  = !tag_busy[tag];
      if (wr_valid_n[p] && (longint'(wr_n[p].addr[AddrW-1:LineOffW]) == laddr)) ok = 0;
      foreach (comm_list[i]) begin
        if ((ml[comm_list[i]].laddr == laddr) && ml[comm_list[i]].freeable) ok = 0;
      end
      foreach (b_due[i]) if ((b_due[i] <= cycle + 1) && (ml[b_id[i]].laddr == laddr)) ok = 0;
      if (ok) begin
        fwd_lk_valid <= 1'b1;
        fwd_lk.pair  <= pair_t'(p);
        fwd_lk.line  <= line_addr_t'(laddr);
        fwd_lk.tag   <= trk_t'(tag);
        fwd_busy = 1;
        fwd_pair = p;
        fwd_laddr = laddr;
        fwd_tag = tag;
        tag_busy[tag] = 1;
        if (commit_n != '0) begin
          fwd_expect_late = 1;
          n_fwd_at_commit++;
        end
        else expect_overlay(p, laddr, tag);
      end
    end
    fwd_unpin_valid <= 1'b0;
    for (int i = 0; i < unpin_due.size(); i++) begin
      if (unpin_due[i] <= cycle) begin
        int t;
        t = unpin_tag[i];
        fwd_unpin_valid <= 1'b1;
        fwd_unpin <= trk_t'(t);
        for (int k = 0; k < pin_lines[t].size(); k++) unpin_line(pin_lines[t][k]);
        pin_lines[t].delete();
        tag_busy[t] = 0;
        unpin_tag.delete(i);
        unpin_due.delete(i);
        break;
      end
    end

    // injection
    if (inj_done) inj.arm <= 1'b0;
    else if (inj_req && !inj.arm) begin
      inj_req = 0;
      inj.arm <= 1'b1;
      inj.target <= inj_target;
      inj.double_bit <= inj_double;
      inj.bit_pos <= 7'(inj_bitpos);
      inj.pair <= '0;
      inj.core <= 1'b0;
    end

    wr_valid <= wr_valid_n;
    wr <= wr_n;
    flush <= flush_n;
    commit <= commit_n;
    commit_epoch <= commit_epoch_n;
    discard <= discard_n;
  endtask

  function automatic int freeable_total();
    int n;
    n = 0;
    for (int p = 0; p < NumPairs; p++) n += freeable[p].size();
    return n;
  endfunction

  function automatic void mark_bad(longint laddr);
    foreach (open_list[i]) if (ml[open_list[i]].laddr == laddr) ml[open_list[i]].bad = 1;
    foreach (comm_list[i]) if (ml[comm_list[i]].laddr == laddr) ml[comm_list[i]].bad = 1;
  endfunction

  // a drained line must be the oldest copy of its address still held, and owned by the pair
  task automatic drain_check();
    pick_t pk;
    int head;
    longint laddr;
    int lo;
    int hi;
    if (picks.size() == 0) begin
      fail("drained line without a pick");
      return;
    end
    pk = picks.pop_front();
    n_drained++;
    if ((drain_line.line != pk.cand.line) || (int'(drain_line.pair) != pk.pair)) begin
      fail("drained line differs from the pick");
    end
    laddr = longint'(drain_line.addr);
    head  = -1;
    foreach (comm_list[i]) begin
      int id;
      id = comm_list[i];
      if ((ml[id].laddr == laddr) && !ml[id].freeable && (head < 0)) begin
        if (ml[id].st == StCommitted) head = id;
        else if (ml[id].st == StDrained) begin
          head = -2;
          n_sametag_waits++;
        end
      end
    end
    if (head == -2) begin
      fail($sformatf("line %0h drained events_before its older copy was freed", laddr));
      return;
    end
    if (head < 0) begin
      fail($sformatf("drained line %0h of pair %0d is not committed in the model", laddr, pk.pair));
      return;
    end
    if (ml[head].pair != pk.pair) begin
      fail($sformatf(
           "line %0h of pair %0d drained ahead of the older copy of pair %0d",
           laddr,
           pk.pair,
           ml[head].pair
           ));
      return;
    end
    ml[head].st = StDrained;
    last_drained_line = int'(drain_line.line);
    if (drain_line.mask != ml[head].mask) begin
      fail($sformatf("drained mask of %0h is %h expected %h", laddr, drain_line.mask, ml[head].mask
           ));
    end else if (!ml[head].bad) begin
      for (int b = 0; b < LineBytes; b++) begin
        if (ml[head].mask[b] && (drain_line.data[b*8+:8] !== ml[head].data[b*8+:8])) begin
          fail($sformatf(
               "drained byte %0d of %0h is %h expected %h",
               b,
               laddr,
               drain_line.data[b*8+:8],
               ml[head].data[b*8+:8]
               ));
          break;
        end
      end
    end
    lo = BeatsPerLine;
    hi = -1;
    for (int k = 0; k < BeatsPerLine; k++) begin
      if (ml[head].mask[k*StrbW+:StrbW] != '0) begin
        if (k < lo) lo = k;
        hi = k;
      end
    end
    // a line that no beat enabled a byte of has no span to compare
    if ((hi >= 0) && ((int'(pk.cand.first) != lo) || (int'(pk.cand.last) != hi))) begin
      fail($sformatf("drain span %0d..%0d expected %0d..%0d", pk.cand.first, pk.cand.last, lo, hi));
    end
    b_line.push_back(int'(drain_line.line));
    b_id.push_back(head);
    b_due.push_back(cycle + $urandom_range(1, free_delay));
  endtask

  always @(posedge clk_i) cycle <= cycle + 1;

  // sequences
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk_i);
  endtask

  task automatic do_reset(int n);
    @(negedge clk_i);
    rst_ni = 1'b0;
    model_reset();
    inj = '0;
    inj_req = 0;
    repeat (n) @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  task automatic quiesce(int limit);
    int t;
    gen_random = 0;
    fwd_enable = 0;
    for (int p = 0; p < NumPairs; p++) quota_block[p] = 0;
    t = 0;
    while (t < limit) begin
      bit busy;
      @(negedge clk_i);
      t++;
      busy = 0;
      for (int p = 0; p < NumPairs; p++) begin
        if (wr_valid[p] || (beat_q[p].size() != 0)) begin
          busy = 1;
          if (refuse[p] && !closing[p]) req_marker[p] = 1;
        end
        if (!wr_valid[p] && (beat_q[p].size() == 0) && (open_cnt[p] > 0) && !closing[p]) begin
          req_marker[p] = 1;
        end
        if (closing[p] || (open_cnt[p] > 0) || (committed_cnt[p] > 0)) busy = 1;
      end
      if (fwd_busy || (unpin_due.size() != 0) || (b_due.size() != 0) || (picks.size() != 0)) begin
        busy = 1;
      end
      if (!busy) break;
    end
    if (t >= limit) fail("traffic did not drain");
  endtask

  // targets: beats in_line a line and new-line lookups
  task automatic measure_targets();
    int start;
    int stalls;
    int in_line;
    int allocs0;
    int first_alloc;
    int last_alloc;
    int count;
    int freed0;
    longint last_line;
    gen_random = 0;
    drain_enable = 1;
    fwd_enable = 0;
    quota_limit = 2000;

    // one pair, full lines
    stalls = 0;
    in_line = 0;
    for (int l = 0; l < 32; l++) begin
      longint laddr;
      laddr = (longint'(l + 1) << SetW) | longint'(l * 5 % NumSets);
      for (int k = 0; k < 4; k++) beat_q[0].push_back(random_beat(0, laddr, k));
    end
    last_line = -1;
    @(negedge clk_i);
    while ((beat_q[0].size() != 0) || wr_valid[0]) begin
      @(posedge clk_i);
      if (wr_valid[0] && (longint'(wr[0].addr[AddrW-1:LineOffW]) == last_line)) begin
        in_line++;
        if (!wr_ready[0]) stalls++;
      end
      if (wr_valid[0] && wr_ready[0]) last_line = longint'(wr[0].addr[AddrW-1:LineOffW]);
      @(negedge clk_i);
    end
    $display("target: %0d beats behind another of the same line, %0d stalled cycles", in_line,
             stalls);
    if ((in_line < 90) || (stalls != 0))
      fail("write acceptance in_line a line below one beat per cycle");
    req_marker[0] = 1;
    quiesce(20000);

    // committed lines in the sets the next phase leaves alone, freed while it runs
    drain_enable = 0;
    for (int set = NumPairs * 48; set < NumSets; set++) begin
      beat_q[0].push_back(random_beat(0, (longint'(300) << SetW) | longint'(set), 0));
    end
    wait_accept(0, stalls);
    req_marker[0] = 1;
    while (committed_cnt[0] < NumSets - NumPairs * 48) wait_cycles(1);
    freed0 = n_freed;
    drain_enable = 1;

    // every pair, one beat per new line
    for (int p = 0; p < NumPairs; p++) begin
      for (int l = 0; l < 48; l++) begin
        longint laddr;
        laddr = (longint'(p * 64 + l + 1) << SetW) | longint'((p * 48 + l) % NumSets);
        beat_q[p].push_back(random_beat(p, laddr, l % 4));
      end
    end
    allocs0 = n_allocs;
    first_alloc = -1;
    last_alloc = 0;
    count = 0;
    while (n_allocs - allocs0 < NumPairs * 48) begin
      @(posedge clk_i);
      if (alloc.valid) begin
        if (first_alloc < 0) first_alloc = cycle;
        last_alloc = cycle;
        count++;
      end
      @(negedge clk_i);
      if (cycle - first_alloc > 5000 && first_alloc >= 0) break;
    end
    $display("target: %0d new-line lookups in %0d cycles, %0d lines freed in other sets meanwhile",
             count, last_alloc - first_alloc + 1, n_freed - freed0);
    if (n_freed == freed0) fail("no line freed during the lookup measurement");
    if (count * 100 < (last_alloc - first_alloc + 1) * 95) begin
      fail("new-line lookups below one per cycle");
    end
    for (int p = 0; p < NumPairs; p++) req_marker[p] = 1;
    quiesce(20000);
  endtask


  // cycles that a presented beat of the pair waits, until it is accepted
  task automatic wait_accept(int p, output int waited);
    waited = 0;
    while ((beat_q[p].size() != 0) || wr_valid[p]) begin
      @(posedge clk_i);
      if (wr_valid[p] && !wr_ready[p]) waited++;
      @(negedge clk_i);
    end
  endtask

  // consecutive lines at one beat per cycle, one pair and then every pair
  task automatic stream_targets();
    int stalls[NumPairs];
    int beats;
    int cycles;
    int total;
    longint base[NumPairs];
    gen_random   = 0;
    drain_enable = 1;
    fwd_enable   = 0;
    quota_limit  = 2000;

    for (int pass = 0; pass < 2; pass++) begin
      int pairs;
      pairs = (pass == 0) ? 1 : NumPairs;
      for (int p = 0; p < pairs; p++) begin
        base[p]   = (longint'(p + 2) << (SetW + 4)) + longint'(p * 40);
        stalls[p] = 0;
        for (int l = 0; l < 32; l++) begin
          for (int k = 0; k < 4; k++) beat_q[p].push_back(random_beat(p, base[p] + l, k));
        end
      end
      beats  = 0;
      cycles = 0;
      @(negedge clk_i);
      while (1) begin
        bit busy;
        busy = 0;
        @(posedge clk_i);
        for (int p = 0; p < pairs; p++) begin
          // the first line of each pair takes the normal lookup
          if (wr_valid[p] && !wr_ready[p] && (longint'(wr[p].addr[AddrW-1:LineOffW]) != base[p]))
            stalls[p]++;
          if (wr_valid[p] && wr_ready[p]) beats++;
          if ((beat_q[p].size() != 0) || wr_valid[p]) busy = 1;
        end
        cycles++;
        @(negedge clk_i);
        if (!busy) break;
      end
      total = 0;
      for (int p = 0; p < pairs; p++) total += stalls[p];
      $display(
          "target: %0d pairs stream %0d consecutive lines each, %0d stalled cycles after the first line",
          pairs, 32, total);
      // the first beat of each new line waits the one cycle of its swap
      if ((pass == 0) && (total > 31)) fail("one pair streaming consecutive lines stalled");
      // four pairs need one new line per cycle between them, which the lookup serves exactly
      if ((pass == 1) && ((total - pairs * 31) * 20 > beats)) begin
        fail($sformatf("pairs streaming together stalled %0d cycles for %0d beats", total, beats));
      end
      for (int p = 0; p < pairs; p++) req_marker[p] = 1;
      quiesce(20000);
    end
  endtask

  // an event in the set of a held lookahead result, then the line's first beat
  typedef enum int {
    EvNone,
    EvAlloc,
    EvFree,
    EvCommit,
    EvDiscard,
    EvRefusal,
    EvQuota
  } set_ev_e;

  task automatic lookahead_event(set_ev_e ev, int round);
    longint line0;
    longint next;
    longint other;
    int set_next;
    int waited;
    line0 = (longint'(round + 40) << SetW) + longint'(round * 7 + 30);
    next = line0 + 1;
    set_next = set_of(next);

    // a committed line of pair 1 in the set, held back from the drain
    if (ev == EvFree) begin
      drain_enable = 0;
      beat_q[1].push_back(random_beat(1, (longint'(round + 90) << SetW) | set_next, 0));
      wait_accept(1, waited);
      req_marker[1] = 1;
      while (committed_cnt[1] == 0) wait_cycles(1);
    end
    // pair 1 holds one open line there, so a second one is refused by the set rule
    if (ev == EvRefusal) begin
      beat_q[1].push_back(random_beat(1, (longint'(round + 90) << SetW) | set_next, 0));
      wait_accept(1, waited);
    end
    // an open line of pair 1 elsewhere, for its commit or discard
    if (NumPairs > 1) begin
      other = (longint'(round + 200) << SetW) | longint'(set_next ^ 1);
      beat_q[1].push_back(random_beat(1, other, 0));
      wait_accept(1, waited);
    end

    for (int k = 0; k < 4; k++) beat_q[0].push_back(random_beat(0, line0, k));
    wait_accept(0, waited);
    wait_cycles(8);

    unique case (ev)
      EvAlloc: begin
        beat_q[1].push_back(random_beat(1, (longint'(round + 120) << SetW) | set_next, 2));
        wait_accept(1, waited);
      end
      EvFree: begin
        int freed;
        freed = n_freed;
        drain_enable = 1;
        while (n_freed == freed) wait_cycles(1);
      end
      EvCommit: begin
        req_marker[1] = 1;
        wait_cycles(1);
        while (closing[1]) wait_cycles(1);
      end
      EvDiscard: begin
        req_discard[1] = 1;
        wait_cycles(2);
      end
      EvRefusal: begin
        beat_q[1].push_back(random_beat(1, (longint'(round + 150) << SetW) | set_next, 1));
        while (!refuse[1]) wait_cycles(1);
      end
      EvQuota: quota_block[0] = 1;
      default: ;
    endcase
    wait_cycles(2);

    // without quota the beat must be refused, so that its epoch can close in front of it
    if (ev == EvQuota) begin
      int t;
      beat_q[0].push_back(random_beat(0, next, 0));
      t = 0;
      while (!refuse[0] && (t < 100)) begin
        wait_cycles(1);
        t++;
      end
      if (!refuse[0]) fail("held allocation without quota neither taken nor refused");
      quota_block[0] = 0;
      wait_accept(0, waited);
      for (int p = 0; p < NumPairs; p++) req_marker[p] = 1;
      quiesce(20000);
      return;
    end

    beat_q[0].push_back(random_beat(0, next, 0));
    wait_accept(0, waited);
    $display("lookahead: %s in the next line's set, its first beat waited %0d cycles", ev.name(),
             waited);
    // a held result swaps the line in one cycle, a lookup takes three
    if ((ev == EvNone) && (waited != 1)) fail("held lookahead result not taken");
    if ((ev != EvNone) && (waited < 3)) fail($sformatf("held result taken after %s", ev.name()));
    for (int p = 0; p < NumPairs; p++) req_marker[p] = 1;
    quiesce(20000);
    drain_enable = 1;
  endtask

  task automatic lookahead_directed();
    gen_random = 0;
    drain_enable = 1;
    fwd_enable = 0;
    quota_limit = 2000;
    active = '1;
    for (int round = 0; round < 2; round++) begin
      lookahead_event(EvNone, round);
      lookahead_event(EvFree, round);
      lookahead_event(EvCommit, round);
      lookahead_event(EvQuota, round);
      if (NumPairs > 1) begin
        lookahead_event(EvAlloc, round);
        lookahead_event(EvDiscard, round);
        lookahead_event(EvRefusal, round);
      end
    end
  endtask

  // held results of every pair taken in one cycle. Each pair opens the line after line0 with
  // one beat, writes line0 and then presents the first beat of the next line together with the
  // other pairs, so every held result is a hit. In the second round the last pair finds no
  // open line there and holds an allocation instead. It writes line0 after the others, so the
  // turn is its own when the first beats arrive.
  task automatic held_together_directed();
    longint line0[NumPairs];
    int waited[NumPairs];
    int took_at[NumPairs];
    int opened;
    gen_random = 0;
    drain_enable = 1;
    fwd_enable = 0;
    quota_limit = 2000;
    active = '1;
    for (int round = 0; round < 2; round++) begin
      opened = (round == 0) ? NumPairs : NumPairs - 1;
      for (int p = 0; p < NumPairs; p++) begin
        line0[p] = (longint'(round * 8 + p + 60) << SetW) + longint'(p * 16 + round * 4 + 100);
      end

      for (int p = 0; p < opened; p++) begin
        beat_q[p].push_back(random_beat(p, line0[p] + 1, 3));
        wait_accept(p, waited[p]);
      end
      for (int p = 0; p < NumPairs; p++) begin
        for (int k = 0; k < 4; k++) beat_q[p].push_back(random_beat(p, line0[p], k));
        wait_accept(p, waited[p]);
      end
      wait_cycles(8);

      // first beats of every pair in one cycle
      for (int p = 0; p < NumPairs; p++) begin
        beat_q[p].push_back(random_beat(p, line0[p] + 1, 0));
        waited[p]  = 0;
        took_at[p] = -1;
      end
      for (int t = 0; t < 100; t++) begin
        bit busy;
        busy = 0;
        @(posedge clk_i);
        for (int p = 0; p < NumPairs; p++) begin
          if (wr_valid[p] && !wr_ready[p]) waited[p]++;
          if (wr_valid[p] && wr_ready[p]) took_at[p] = cycle;
          if ((beat_q[p].size() != 0) || wr_valid[p]) busy = 1;
        end
        @(negedge clk_i);
        if (!busy) break;
      end
      for (int p = 0; p < NumPairs; p++) begin
        if (took_at[p] < 0) begin
          fail($sformatf("held round %0d: pair %0d first beat not taken", round, p));
        end else if (waited[p] != 1) begin
          fail($sformatf("held round %0d: pair %0d waited %0d cycles", round, p, waited[p]));
        end else if (took_at[p] != took_at[0]) begin
          fail($sformatf("held round %0d: pair %0d taken apart from pair 0", round, p));
        end
      end
      $display("held results: round %0d, %0d pairs took their first beat at cycle %0d", round,
               NumPairs, took_at[0]);

      for (int p = 0; p < NumPairs; p++) req_marker[p] = 1;
      quiesce(20000);
    end
  endtask

  // ecc: corrected and uncorrectable, committed and open
  task automatic ecc_directed();
    longint la;
    longint lb;
    int events_before;
    gen_random = 0;
    drain_enable = 0;
    fwd_enable = 0;
    quota_limit = 2000;
    la = (longint'(7) << SetW) | 11;
    lb = (longint'(9) << SetW) | 12;

    for (int kind = 0; kind < 3; kind++) begin
      events_before = ecc_events;
      inj_double = kind != 0;
      inj_bitpos = $urandom_range(0, 60);
      inj_req = 1;
      for (int k = 0; k < 4; k++) beat_q[0].push_back(random_beat(0, la, k));
      beat_q[0].push_back(random_beat(0, lb, 0));
      if (kind == 2) begin
        beat_q[0].push_back(random_beat(0, la, 1));
        beat_q[0].push_back(random_beat(0, lb, 1));
      end
      wait_cycles(60);
      if (n_inj == 0) fail("injection not taken");
      if (kind == 2) begin
        if ((ecc_events == events_before) || last_ecc_corr || (last_ecc_kind != int'(ErrMmData)) ||
            (last_ecc_pair != 0) || (last_ecc_addr[AddrW-1:LineOffW] != la[LineAddrW-1:0])) begin
          fail("uncorrectable error in an open line not reported as a mismatch of its pair");
        end
        wait_cycles(10);
        if (open_cnt[0] != 0) fail("open lines left after the mismatch discard");
      end else begin
        req_marker[0] = 1;
        wait_cycles(40);
        drain_enable = 1;
        wait_cycles(80);
        if (ecc_events == events_before) fail("injected error not reported");
        else if (last_ecc_addr[AddrW-1:LineOffW] != la[LineAddrW-1:0]) fail("ecc address wrong");
        else if ((kind == 0) && !last_ecc_corr) fail("single-bit error not corrected");
        else if ((kind == 1) && (last_ecc_corr || (last_ecc_kind != int'(ErrSbufEcc)) ||
                                  (last_ecc_pair != 0))) begin
          fail("uncorrectable error in a committed line not fatal for its owner");
        end
      end
      quiesce(5000);
      drain_enable = 0;
      n_inj = 0;
    end
    drain_enable = 1;
  endtask

  // one armed injection, then the beats of one line in their own epoch, committed
  task automatic inj_line(longint laddr, bit double_bit, int bitpos);
    int waited;
    n_inj = 0;
    inj_double = double_bit;
    inj_bitpos = bitpos;
    inj_req = 1;
    wait_cycles(3);
    for (int k = 0; k < 4; k++) beat_q[0].push_back(random_beat(0, laddr, k));
    wait_accept(0, waited);
    req_marker[0] = 1;
    wait_cycles(1);
    while (closing[0]) wait_cycles(1);
    wait_cycles(4);
    if (n_inj != 1) fail("injection not taken by the line's write");
  endtask

  // two copies of one line in two ways, read together by one fwd lookup
  task automatic ecc_multi_directed();
    longint la;
    int tag;
    int first_line;
    addr_t report_addr;
    int events_before;
    int multi_before;
    int corr_before;
    int word_first;
    int word_second;
    bit uncorr;
    gen_random   = 0;
    drain_enable = 0;
    fwd_enable   = 0;
    quota_limit  = 2000;
    for (int round = 0; round < 4; round++) begin
      la = (longint'(round + 17) << SetW) | longint'(round + 100);
      word_first = $urandom_range(0, 1);
      word_second = 1 - word_first;
      // the last round flips both words of one write
      uncorr = round == 2;
      if (round == 3) begin
        inj_line(la, 1'b1, 71);
      end else begin
        // bit_pos reaches bit 127, so word 1 takes its low 56 bits
        inj_line(la, 1'b0, word_first * 72 + $urandom_range(0, 54));
        inj_line(la, uncorr, word_second * 72 + $urandom_range(0, 54));
      end
      if (committed_cnt[0] != ((round == 3) ? 1 : 2)) fail("copies of the line not committed");

      events_before = ecc_events;
      multi_before = ecc_multi_events;
      corr_before = n_corrected;
      tag = 0;
      while (tag_busy[tag]) tag++;
      @(negedge clk_i);
      fwd_lk_valid = 1'b1;
      fwd_lk.pair = '0;
      fwd_lk.line = line_addr_t'(la);
      fwd_lk.tag = trk_t'(tag);
      fwd_busy = 1;
      fwd_pair = 0;
      fwd_laddr = la;
      fwd_tag = tag;
      tag_busy[tag] = 1;
      expect_overlay(0, la, tag);
      // an uncorrectable word reads as it was stored
      if (uncorr) fwd_exp_bad = 1;
      while (fwd_busy) wait_cycles(1);
      wait_cycles(2);

      if (ecc_events != events_before + 1) begin
        fail($sformatf("%0d ecc reports for one read of two flipped words", ecc_events - events_before));
      end else if (ecc_multi_events != multi_before + 1) begin
        fail("report of two errors in one cycle without multi");
      end else if (uncorr) begin
        // the committed uncorrectable copy is fatal whatever its bank, the other adds one
        if (last_ecc_corr || (last_ecc_kind != int'(ErrSbufEcc)) || (last_ecc_extra != 1) ||
            (int'(last_ecc_addr[LineOffW-1:0]) != word_second * 8)) begin
          fail($sformatf("fatal copy in word %0d reported as corrected %0d kind %0d extra %0d at %h",
                         word_second, last_ecc_corr, last_ecc_kind, last_ecc_extra, last_ecc_addr));
        end
      end else if (!last_ecc_corr || (last_ecc_extra != 1) || (n_corrected != corr_before + 2)) begin
        fail($sformatf("two corrected words reported as %0d extra", last_ecc_extra));
      end else if ((round == 3) && (last_ecc_addr[LineOffW-1:0] != '0)) begin
        fail("corrected words of one line not reported from the lowest word");
      end
      report_addr = last_ecc_addr;
      if (round < 2) begin
        // the lower way of the two copies names the word
        int drained;
        int word_lower;
        drained = n_drained;
        drain_enable = 1;
        while (n_drained == drained) wait_cycles(1);
        first_line = last_drained_line;
        while (n_drained < drained + 2) wait_cycles(1);
        word_lower = ((first_line % Ways) < (last_drained_line % Ways)) ? word_first : word_second;
        if (int'(report_addr[LineOffW-1:0]) != word_lower * 8) begin
          fail("equal errors of one cycle not reported from the lowest bank");
        end
      end
      drain_enable = 1;
      quiesce(5000);
      drain_enable = 0;
      n_inj = 0;
    end
    drain_enable = 1;
  endtask

  // an armed injection waits for a bank write, whatever the drain reads meanwhile
  task automatic inj_read_directed();
    longint lx;
    int events_before;
    int waited;
    gen_random   = 0;
    drain_enable = 0;
    fwd_enable   = 0;
    quota_limit  = 2000;
    for (int l = 0; l < 8; l++) begin
      for (int k = 0; k < 4; k++) begin
        beat_q[0].push_back(random_beat(0, (longint'(l + 50) << SetW) | longint'(l + 40), k));
      end
    end
    wait_accept(0, waited);
    req_marker[0] = 1;
    while (committed_cnt[0] < 8) wait_cycles(1);
    wait_cycles(10);

    n_inj = 0;
    inj_double = 0;
    inj_bitpos = $urandom_range(0, 60);
    inj_req = 1;
    wait_cycles(3);
    drain_enable = 1;
    while (committed_cnt[0] != 0) wait_cycles(1);
    wait_cycles(10);
    if (n_inj != 0) fail("injection taken by a bank read");

    events_before = ecc_events;
    lx = (longint'(61) << SetW) | 70;
    for (int k = 0; k < 4; k++) beat_q[0].push_back(random_beat(0, lx, k));
    req_marker[0] = 1;
    quiesce(5000);
    if (n_inj != 1) fail("injection not taken by the next bank write");
    else if ((ecc_events == events_before) || !last_ecc_corr ||
             (last_ecc_addr[AddrW-1:LineOffW] != lx[LineAddrW-1:0])) begin
      fail("injected flip not reported on the written line");
    end
    n_inj = 0;
  endtask

  // commit and discard of one pair in one cycle: the closing epoch commits, the open one goes
  task automatic commit_discard_directed();
    int waited;
    gen_random   = 0;
    drain_enable = 1;
    fwd_enable   = 0;
    quota_limit  = 2000;
    for (int round = 0; round < 4; round++) begin
      for (int l = 0; l < 4; l++) begin
        for (int k = 0; k < 4; k++) begin
          beat_q[0].push_back(random_beat(
                              0, (longint'(round * 8 + l + 20) << SetW) | longint'(l + 90), k));
        end
      end
      wait_accept(0, waited);
      req_both[0]   = 1;
      req_marker[0] = 1;
      wait_cycles(2);
      for (int l = 0; l < 2 + round; l++) begin
        beat_q[0].push_back(random_beat(
                            0, (longint'(round * 8 + l + 24) << SetW) | longint'(l + 90), 0));
      end
      while (req_both[0]) wait_cycles(1);
      quiesce(20000);
      if (line_cnt[0] != 0) fail("lines left after a commit and discard in one cycle");
    end
  endtask

  // Two pairs stream new lines while permission or quota falls in the cycle after each line is
  // shown. A line shown for the next cycle must be swapped in and take its beat.
  task automatic shown_line_directed();
    gen_random   = 0;
    drain_enable = 1;
    fwd_enable   = 0;
    quota_limit  = 2000;
    for (int mode = 0; mode < 2; mode++) begin
      int waited;
      perm_drop = mode == 0;
      pool_race = mode == 1;
      for (int p = 0; p < 2; p++) begin
        for (int l = 0; l < 24; l++) begin
          longint la;
          la = (longint'(mode * 4 + p + 40) << (SetW + 2)) + longint'(l);
          beat_q[p].push_back(random_beat(p, la, l % 4));
          if (l % 3 == 0) beat_q[p].push_back(random_beat(p, la, (l + 1) % 4));
        end
      end
      wait_accept(0, waited);
      wait_accept(1, waited);
      perm_drop = 0;
      pool_race = 0;
      req_marker[0] = 1;
      req_marker[1] = 1;
      quiesce(5000);
    end
    if (n_withdrawn != 0) fail($sformatf("%0d shown lines withdrawn", n_withdrawn));
  endtask

  // discard swept across a merge flush of the same pair
  task automatic discard_directed();
    longint la;
    longint lb;
    longint lc;
    gen_random = 0;
    drain_enable = 1;
    fwd_enable = 0;
    quota_limit = 2000;
    la = (longint'(3) << SetW) | 21;
    lb = (longint'(5) << SetW) | 22;
    lc = (longint'(6) << SetW) | 23;
    for (int delay = 0; delay < 28; delay++) begin
      beat_q[0].push_back(random_beat(0, la, 0));
      beat_q[0].push_back(random_beat(0, lb, 0));
      beat_q[0].push_back(random_beat(0, la, 1));
      beat_q[0].push_back(random_beat(0, lc, 0));
      wait_cycles(delay);
      req_discard[0] = 1;
      wait_cycles(30);
      if (open_cnt[0] != 0) fail($sformatf("open lines left after a discard %0d cycles in", delay));
      beat_q[0].push_back(random_beat(0, lb, 2));
      quiesce(5000);
    end
  endtask

  // a beat of the renumbered epoch for the line still in the gather register, in the cycle
  // after the discard, must wait for a lookup and land in a new line
  task automatic late_discard_directed();
    int waited;
    gen_random   = 0;
    drain_enable = 1;
    fwd_enable   = 0;
    quota_limit  = 2000;
    for (int round = 0; round < 6; round++) begin
      longint la;
      la = (longint'(round + 60) << SetW) | longint'(round + 40);
      beat_q[0].push_back(random_beat(0, la, 0));
      wait_accept(0, waited);
      wait_cycles(round);
      req_discard[0] = 1;
      @(posedge clk_i);
      @(negedge clk_i);
      if (discard[0] !== 1'b1) fail("directed discard not presented");
      beat_q[0].push_back(random_beat(0, la, 1));
      wait_accept(0, waited);
      if (open_cnt[0] != 1) fail($sformatf("%0d open lines after the beat behind a discard", open_cnt[0]));
      req_marker[0] = 1;
      quiesce(20000);
      if (line_cnt[0] != 0) fail("lines left after the beat behind a discard");
    end
  endtask

  // a fwd lookup of one line by one pair, presented at the next falling edge
  task automatic fwd_read(int pair, longint laddr);
    int tag;
    tag = 0;
    while (tag_busy[tag]) tag++;
    @(negedge clk_i);
    fwd_lk_valid = 1'b1;
    fwd_lk.pair = pair_t'(pair);
    fwd_lk.line = line_addr_t'(laddr);
    fwd_lk.tag = trk_t'(tag);
    fwd_busy = 1;
    fwd_pair = pair;
    fwd_laddr = laddr;
    fwd_tag = tag;
    tag_busy[tag] = 1;
    expect_overlay(pair, laddr, tag);
  endtask

  // SR-3: a discard in every cycle from a new line's first beat to the end of its lookup; the
  // line must go, and the next epoch of the same number must commit only its own line
  task automatic sr3_discard_lookup_directed();
    gen_random   = 0;
    drain_enable = 1;
    fwd_enable   = 0;
    quota_limit  = 2000;
    for (int delay = 0; delay < 12; delay++) begin
      longint la;
      longint lb;
      int waited;
      la = (longint'(delay + 2) << SetW) | longint'(delay + 30);
      lb = (longint'(delay + 3) << SetW) | longint'(delay + 30);
      for (int p = 0; p < 2; p++) beat_q[p].push_back(random_beat(p, la, p));
      wait_cycles(delay);
      req_discard[0] = 1;
      wait_cycles(30);
      if (open_cnt[0] != 0) fail($sformatf("open lines left after a discard %0d cycles in", delay));
      beat_q[0].push_back(random_beat(0, lb, 1));
      wait_accept(0, waited);
      req_marker[0] = 1;
      quiesce(5000);
      if (line_cnt[0] != 0) fail($sformatf("stale line left by a discard %0d cycles in", delay));
    end
  endtask

  // SR-3: a discard in every cycle from the head request of a held line to the merge of its
  // first beat; neither line of the epoch may stay
  task automatic sr3_discard_held_directed();
    gen_random   = 0;
    drain_enable = 1;
    fwd_enable   = 0;
    quota_limit  = 2000;
    for (int delay = 0; delay < 6; delay++) begin
      longint la;
      la = (longint'(delay + 20) << SetW) | longint'(delay + 80);
      for (int k = 0; k < 4; k++) beat_q[0].push_back(random_beat(0, la, k));
      while (beat_q[0].size() != 0) @(negedge clk_i);
      wait_cycles(8);
      beat_q[0].push_back(random_beat(0, la + 1, 0));
      wait_cycles(delay);
      req_discard[0] = 1;
      wait_cycles(30);
      if (open_cnt[0] != 0) begin
        fail($sformatf("open lines left after a discard %0d cycles into a held line", delay));
      end
      quiesce(5000);
      if (line_cnt[0] != 0) fail($sformatf("stale line left by a discard %0d cycles in", delay));
    end
  endtask

  // SR-3: the marker in every cycle around the epoch's last beat; the committed line must hold
  // every beat of its epoch
  task automatic sr3_marker_directed();
    gen_random   = 0;
    drain_enable = 1;
    fwd_enable   = 0;
    quota_limit  = 2000;
    for (int offset = 0; offset < 4; offset++) begin
      for (int lines = 1; lines <= 2; lines++) begin
        longint la;
        la = (longint'(offset * 2 + lines + 40) << SetW) | longint'(offset + 60);
        for (int l = 0; l < lines; l++) begin
          for (int k = 0; k < 4; k++) beat_q[0].push_back(random_beat(0, la + l, k));
        end
        while (beat_q[0].size() != 0) @(negedge clk_i);
        wait_cycles(offset);
        req_marker[0] = 1;
        quiesce(5000);
        if (line_cnt[0] != 0) fail("lines left after a marker beside the last beat");
      end
    end
  endtask

  // SR-4: fwd reads of lines whose ways were freed, in every cycle around the allocation of a
  // new line of the reading pair in one of those ways
  task automatic sr4_fwd_alloc_directed();
    longint olds[Ways];
    int waited;
    gen_random   = 0;
    drain_enable = 1;
    fwd_enable   = 0;
    quota_limit  = 2000;
    for (int w = 0; w < Ways; w++) begin
      olds[w] = (longint'(w + 80) << SetW) | 77;
      for (int k = 0; k < 4; k++) beat_q[0].push_back(random_beat(0, olds[w], k));
    end
    wait_accept(0, waited);
    req_marker[0] = 1;
    quiesce(5000);
    for (int offset = 0; offset < 6; offset++) begin
      for (int w = 0; w < Ways; w++) begin
        longint lb;
        lb = (longint'(offset * Ways + w + 90) << SetW) | 77;
        beat_q[0].push_back(random_beat(0, lb, 0));
        wait_cycles(offset);
        fwd_read(0, olds[w]);
        while (fwd_busy) wait_cycles(1);
        if (fwd_exp_mask != '0) fail("freed line still in the model");
        req_marker[0] = 1;
        quiesce(5000);
      end
    end
  endtask

  // SR-4: a line allocated by a beat that enables no byte, written later in its epoch, as a
  // shared atomic does; the drain must take it only with its write
  task automatic sr4_atomic_line_directed();
    gen_random   = 0;
    drain_enable = 1;
    fwd_enable   = 0;
    quota_limit  = 2000;
    for (int gap = 0; gap < 8; gap++) begin
      longint la;
      beat_t empty;
      int waited;
      la = (longint'(gap + 100) << SetW) | longint'(gap + 120);
      empty = random_beat(0, la, gap % BeatsPerLine);
      empty.strb = '0;
      beat_q[0].push_back(empty);
      wait_accept(0, waited);
      wait_cycles(gap);
      beat_q[0].push_back(random_beat(0, la, gap % BeatsPerLine));
      wait_accept(0, waited);
      req_marker[0] = 1;
      quiesce(5000);
      if (line_cnt[0] != 0) fail("atomic's line left after its commit");
    end
  endtask

  // SR-2: single and double flips in each tag RAM, on an open and on a committed line; a
  // lookup and a fwd read of the set find them, and the other lines of the set are unaffected
  task automatic sr2_tag_inj_directed();
    gen_random   = 0;
    fwd_enable   = 0;
    quota_limit  = 2000;
    for (int target = 0; target < 2; target++) begin
      for (int kind = 0; kind < 3; kind++) begin
        longint la;
        longint lb;
        longint lc;
        int waited;
        int events_before;
        int set;
        bit committed;
        bit double_bit;
        set = 130 + target * 4 + kind;
        committed = kind != 1;
        double_bit = kind != 0;
        la = (longint'(5) << SetW) | longint'(set);
        lb = (longint'(6) << SetW) | longint'(set);
        lc = (longint'(7) << SetW) | longint'(set);
        drain_enable = 0;
        // another line of the set, committed before the flip
        for (int k = 0; k < 4; k++) beat_q[2].push_back(random_beat(2, lc, k));
        wait_accept(2, waited);
        req_marker[2] = 1;
        wait_cycles(30);

        n_inj = 0;
        inj_target = (target == 0) ? InjTagWr : InjTagFwd;
        inj_double = double_bit;
        inj_bitpos = $urandom_range(0, TagW + 6);
        inj_req = 1;
        wait_cycles(3);
        for (int k = 0; k < 4; k++) beat_q[0].push_back(random_beat(0, la, k));
        wait_accept(0, waited);
        if (committed) begin
          req_marker[0] = 1;
          wait_cycles(30);
        end
        if (n_inj != 1) fail("tag injection not taken by the line's allocation");
        events_before = ecc_events;

        // a lookup and a fwd read of the set
        for (int k = 0; k < 2; k++) beat_q[1].push_back(random_beat(1, lb, k));
        wait_accept(1, waited);
        wait_cycles(4);
        fwd_read(1, lc);
        while (fwd_busy) wait_cycles(1);
        wait_cycles(4);

        if (ecc_events == events_before) begin
          fail($sformatf("tag flip in RAM %0d kind %0d not reported", target, kind));
        end else if (!double_bit && (last_ecc_addr[AddrW-1:LineOffW] != la[LineAddrW-1:0])) begin
          fail($sformatf("tag flip reported at %h", last_ecc_addr));
        end else if (last_ecc_addr[LineOffW+:SetW] != set_t'(set)) begin
          // an uncorrectable tag is reported with the tag bits as read
          fail($sformatf("uncorrectable tag reported at %h", last_ecc_addr));
        end else if (!double_bit && !last_ecc_corr) begin
          fail("single tag flip not corrected");
        end else if (double_bit && !committed &&
                     (last_ecc_corr || (last_ecc_kind != int'(ErrMmData)) || (last_ecc_pair != 0))) begin
          fail("uncorrectable tag of an open line not a mismatch of its pair");
        end else if (double_bit && committed &&
                     (last_ecc_corr || (last_ecc_kind != int'(ErrSbufEcc)) || (last_ecc_pair != 0))) begin
          fail("uncorrectable tag of a committed line not fatal for its owner");
        end
        inj_target = InjSbuf;
        req_marker[1] = 1;
        drain_enable = 1;
        quiesce(5000);
        n_inj = 0;
      end
    end
  endtask

`include "tests_tag_wb.svh"

  task automatic random_phase(int cycles, bit hot, int rate);
    gen_random = 1;
    hot_sets = hot;
    gen_rate = rate;
    marker_rate = 150;
    discard_rate = 2500;
    fwd_enable = 1;
    drain_enable = 1;
    drain_pick_rate = 40 + $urandom_range(0, 60);
    drain_ready_rate = 30 + $urandom_range(0, 70);
    free_delay = 1 + $urandom_range(0, 30);
    quota_limit = hot ? 120 : 200;
    stream_pct = $urandom_range(0, 60);
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk_i);
      if ($urandom_range(0, 1500) == 0) begin
        inj_double = 0;
        inj_bitpos = $urandom_range(0, 127);
        inj_req = 1;
      end
      if ($urandom_range(0, 999) == 0) begin
        drain_pick_rate  = $urandom_range(5, 100);
        drain_ready_rate = $urandom_range(5, 100);
      end
      if ((c % 2000) == 1000) active[NumPairs-1] = !active[NumPairs-1];
    end
    active = '1;
  endtask

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_sbuf seed %0d, %0d pairs, %0d sets", seed, NumPairs, NumSets);
    errors = 0;
    wr_valid = '0;
    wr = '0;
    flush = '0;
    commit = '0;
    commit_epoch = '0;
    discard = '0;
    active = '1;
    may_alloc = '0;
    may_borrow = '0;
    fwd_lk_valid = 1'b0;
    fwd_lk = '0;
    fwd_unpin_valid = 1'b0;
    fwd_unpin = '0;
    drain_pick_valid = 1'b0;
    drain_pick = '0;
    drain_line_ready = 1'b0;
    drain_free_valid = 1'b0;
    drain_free = '0;
    inj = '0;
    gen_random = 0;
    fwd_enable = 0;
    drain_enable = 0;
    drain_pick_rate = 100;
    drain_ready_rate = 100;
    free_delay = 4;
    quota_limit = 200;
    pool_race = 0;
    perm_drop = 0;
    n_withdrawn = 0;
    n_moved_allocs = 0;
    hot_sets = 0;
    stream_pct = 0;
    for (int p = 0; p < NumPairs; p++) last_laddr[p] = 0;
    do_reset(4);

    measure_targets();
    stream_targets();
    lookahead_directed();
    held_together_directed();
    shown_line_directed();
    ecc_directed();
    inj_read_directed();
    ecc_multi_directed();
    discard_directed();
    commit_discard_directed();
    sr3_discard_lookup_directed();
    sr3_discard_held_directed();
    sr3_marker_directed();
    sr4_fwd_alloc_directed();
    sr4_atomic_line_directed();
    sr2_tag_inj_directed();
    sr7_reads_directed();
    sr7_alloc_directed();
    sr7_freed_directed();

    random_phase(6000, 1, 60);
    quiesce(40000);
    random_phase(3000, 0, 80);

    // reset in mid-traffic, then traffic again
    do_reset(3);
    random_phase(4000, 1, 70);
    quiesce(40000);

    // reads presented in the cycle of a commit, then a discard followed by a beat
    fwd_near_commit = 1;
    random_phase(3000, 1, 70);
    quiesce(40000);
    fwd_near_commit = 0;
    if (n_fwd_at_commit == 0) fail("no read presented in the cycle of a commit");
    late_discard_directed();

    $display(
        "beats %0d allocs %0d drained %0d freed %0d fwd %0d (%0d bytes) refusals rule %0d full %0d quota %0d",
        n_beats, n_allocs, n_drained, n_freed, n_fwd, n_fwd_bytes, n_refuse[1], n_refuse[2],
        n_refuse[3]);
    $display("ecc corrected %0d open %0d fatal %0d, %0d reports of several errors, frees held by pins %0d",
             n_corrected, n_uncorr_open, n_uncorr_fatal, ecc_multi_events, n_pinned_frees);
    $display("reads presented in the cycle of a commit %0d", n_fwd_at_commit);
    $display("lines allocated in the cycle their write moved to the next epoch %0d",
             n_moved_allocs);
    if (n_drained == 0 || n_fwd == 0 || n_freed == 0) fail("traffic did not reach every port");
    for (int p = 0; p < NumPairs; p++) begin
      if (undrained[p] != '0) fail($sformatf("pair %0d still holds committed lines", p));
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * MaxCycles);
    $fatal(1, "watchdog: test hung");
  end

endmodule
