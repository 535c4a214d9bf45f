module eb_core_model
  import eb_pkg::*;
  import eb_env_pkg::*;
#(
    parameter int unsigned CoreIdx = 0
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    output core_req_t core_req_o,
    input  core_rsp_t core_rsp_i,
    output ctrl_in_t  ctrl_o,
    input  ctrl_out_t ctrl_i
);

  localparam int unsigned PairIdx = CoreIdx / 2;
  localparam bit IsChecker = (CoreIdx % 2) == 1;

  typedef enum int {
    StIdle,
    StOpen,
    StEnded,
    StHalted
  } state_e;

  typedef enum int {
    OpStore,
    OpAmo,
    OpSc,
    OpIrq,
    OpShape
  } op_e;

  typedef enum int {
    BStore,
    BAmo,
    BAmoStore,
    BSc,
    BShape
  } b_kind_e;

  // a read request in flight, by its id: a line fill or a single beat
  typedef struct {
    bit               busy;
    bit               sink;
    bit               done;
    bit               fill;
    int unsigned      beats;
    int unsigned      first;
    int unsigned      len;
    int unsigned      users;
    longint unsigned  line;
    logic [LineW-1:0] data;
    axi_resp_e        resp;
    bit               shaped;
    axi_resp_e        expect_resp;
  } slot_t;

  // a read instruction executed ahead of retirement; port marks one whose own request went to
  // the block, unlike an L1 hit or a load served by an earlier instruction's fill
  typedef struct {
    longint unsigned  index;
    int               slot;
    bit               port;
    logic [LineW-1:0] data;
  } read_t;

  // write-through L1 data cache line
  typedef struct {
    bit               valid;
    bit               pending;
    int unsigned      slot;
    longint unsigned  line;
    logic [LineW-1:0] data;
  } l1_line_t;

  state_e                      state;
  longint unsigned             halted_at;
  eb_trace                     trace;
  eb_pair_ref                  ref_model;
  longint unsigned             count;
  longint unsigned             pos;
  longint unsigned             regs           [ NumRegs];
  longint unsigned             stores_done;
  longint unsigned             loads_done;
  slot_t                       slots          [MaxSlots];
  read_t                       reads          [       $];
  l1_line_t                    l1             [ L1Lines];
  int unsigned                 l1_next;
  int unsigned                 next_slot;
  longint unsigned             issue_next;
  int unsigned                 sink_b;
  b_kind_e                     owed_b         [       $];
  longint unsigned             owed_b_pos     [       $];

  // write, atomic or handler store in flight
  bit                          op_active;
  op_e                         op_kind;
  bit                          op_aw_done;
  bit                          op_w_done;
  int unsigned                 op_retire;
  int unsigned                 op_slot;
  longint unsigned             op_addr;
  logic            [DataW-1:0] op_data;
  logic            [StrbW-1:0] op_strb;
  bit                          sc_done;
  axi_resp_e                   sc_resp;
  int unsigned                 aw_wait;
  int unsigned                 w_wait;

  // W beats a cut write still presents before it holds back the rest
  bit                          cut_on;
  int unsigned                 cut_left;

  // shaped write bursts: beats still to present, answers owed, entries presented in this pass
  axi_w_t                      shape_beats    [       $];
  axi_resp_e                   shape_resp     [       $];
  bit                          shape_used     [int unsigned];
  bit                          read_shape_used[int unsigned];

  // delivered interrupt not yet taken
  bit                          irq_pend;
  int unsigned                 irq_pend_id;
  longint unsigned             irq_pend_count;

  // checkpoint out
  bit                          ck_active;
  int unsigned                 ck_ptr;
  ckpt_words_t                 ck_words;
  ckpt_words_t                 history        [longint unsigned];

  // halt and restore
  int unsigned                 ack_delay;
  int unsigned                 rs_ptr;
  ckpt_words_t                 rs_words;
  int unsigned                 stall_left;
  int unsigned                 stall_next;
  longint unsigned             ended_at;
  int unsigned                 marker_wait;
  int unsigned                 limit_quiet;

  core_req_t                   req_q;
  ctrl_in_t                    ctl_q;

  assign core_req_o = req_q;
  assign ctrl_o = ctl_q;

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  // an armed upset count holds the core there until its marker is sent
  function automatic bit upset_due();
    return marker_armed[CoreIdx] && marker_count[CoreIdx] != 0 && count == marker_count[CoreIdx];
  endfunction

  function automatic longint unsigned load_value(logic [LineW-1:0] data, rec_t rec);
    longint unsigned raw;
    int unsigned bytes;
    int unsigned lane;
    bytes = 1 << rec.size;
    lane  = int'(rec.addr & (LineBytes - 1));
    raw   = 0;
    for (int b = 0; b < bytes; b++) raw[8*b+:8] = data[8*(lane+b)+:8];
    if (bytes < 8 && rec.kind != KindLoadU && raw[8*bytes-1]) raw |= ~((64'd1 << (8 * bytes)) - 1);
    return raw;
  endfunction

  function automatic void snapshot(ref ckpt_words_t words);
    for (int w = 0; w < CkptWords; w++) words[w] = 0;
    for (int r = 1; r < NumRegs; r++) words[r-1] = regs[r];
    words[CkptPcWord] = (pos < trace.n) ? trace.recs[pos].pc : trace.end_pc;
    words[CkptCountWord] = count;
    words[CkptStoresWord] = stores_done;
    words[CkptLoadsWord] = loads_done;
    words[CkptPosWord] = pos;
    words[CkptIrqWord] = irq_taken[CoreIdx].size();
  endfunction

  function automatic void start_program();
    for (int r = 0; r < NumRegs; r++) regs[r] = trace.init_regs[r];
    count = 0;
    pos = 0;
    stores_done = 0;
    loads_done = 0;
    irq_pend = 0;
    irq_taken[CoreIdx].delete();
    shape_used.delete();
    read_shape_used.delete();
  endfunction

  function automatic void clear_port(ref core_req_t req, ref ctrl_in_t ctl);
    req.ar_valid = 0;
    req.aw_valid = 0;
    req.w_valid = 0;
    ctl.ckpt_valid = 0;
    op_active = 0;
    op_aw_done = 0;
    op_w_done = 0;
    ck_active = 0;
    issue_next = pos;
    next_slot = 0;
    reads.delete();
  endfunction

  function automatic void apply(rec_t rec);
    if (rec.rd != 0) regs[rec.rd] = rec.rdval;
    count++;
    pos++;
  endfunction

  // count at which the instruction at trace position q retires, with no
  // interrupt taken in between
  function automatic longint unsigned count_at(longint unsigned q);
    return count + (q - pos);
  endfunction

  function automatic bit is_read(rec_t rec);
    return rec.kind inside {KindLoad, KindLoadU, KindLr};
  endfunction

  // presented only as the oldest unretired instruction (K2)
  function automatic bit in_order(rec_t rec);
    return rec.kind inside {KindStore, KindAmo, KindLr, KindSc} || is_device(rec.addr);
  endfunction

  // an answer the test expects to be SLVERR (manager error on a device access)
  function automatic bit error_expected(longint unsigned at, axi_resp_e resp);
    if (resp != RespSlvErr) return 0;
    for (int k = 0; k < expect_slverr_index[PairIdx].size(); k++)
    if (expect_slverr_index[PairIdx][k] == at) return 1;
    return 0;
  endfunction

  // a value another pair can change, so the commit log does not decide it
  function automatic bit value_free(rec_t rec);
    return is_shared(rec.addr) || is_io_addr(rec.addr) || (is_device(rec.addr) && dev_values_free);
  endfunction

  function automatic int shape_find(longint unsigned at);
    for (int k = 0; k < shaped_writes[PairIdx].size(); k++)
    if (shaped_writes[PairIdx][k].index == at && !shape_used.exists(k)) return k;
    return -1;
  endfunction

  function automatic int read_shape_find(longint unsigned at);
    for (int k = 0; k < shaped_reads[PairIdx].size(); k++)
    if (shaped_reads[PairIdx][k].index == at && !read_shape_used.exists(k)) return k;
    return -1;
  endfunction

  // an in-order read takes only a shape that replaces its own request
  function automatic bit read_shape_applies(rec_t rec, longint unsigned at);
    int k;
    k = read_shape_find(at);
    return k >= 0 && (!in_order(rec) || shaped_reads[PairIdx][k].replace);
  endfunction

  // a rollback to position at presents the shaped writes and reads from there on again
  function automatic void shape_rewind(longint unsigned at);
    for (int k = 0; k < shaped_writes[PairIdx].size(); k++)
    if (shaped_writes[PairIdx][k].index >= at && shape_used.exists(k)) shape_used.delete(k);
    for (int k = 0; k < shaped_reads[PairIdx].size(); k++)
    if (shaped_reads[PairIdx][k].index >= at && read_shape_used.exists(k))
      read_shape_used.delete(k);
  endfunction

  function automatic bit slots_idle();
    for (int s = 0; s < MaxSlots; s++) if (slots[s].busy) return 0;
    return 1;
  endfunction

  // IDs are handed out in program order and a read waits for its own slot, because the
  // lowest free slot depends on response timing and the checker would then present other
  // IDs than the main core (K1)
  function automatic int free_slot();
    return slots[next_slot].busy ? -1 : int'(next_slot);
  endfunction

  function automatic void take_slot(int unsigned s, bit fill, longint unsigned addr);
    slots[s].busy   = 1;
    slots[s].sink   = 0;
    slots[s].done   = 0;
    slots[s].fill   = fill;
    slots[s].beats  = 0;
    slots[s].len    = fill ? BeatsPerLine : 1;
    slots[s].users  = 1;
    slots[s].line   = addr >> LineOffW;
    slots[s].resp   = RespOkay;
    slots[s].data   = '0;
    slots[s].shaped = 0;
    next_slot       = (s + 1) % ((read_slots < MaxSlots) ? read_slots : MaxSlots);

    // a wrap fill starts at the beat of the load, an incr fill at the line start
    slots[s].first  = int'((addr >> 4) % BeatsPerLine);
    if (fill && !wrap_fill(addr)) slots[s].first = 0;
  endfunction

  // the burst type of a fill follows the line address, so both cores choose alike
  function automatic bit wrap_fill(longint unsigned addr);
    return ((addr >> LineOffW) & 1) == 1;
  endfunction

  function automatic int l1_find(longint unsigned line);
    for (int e = 0; e < L1Lines; e++) if (l1[e].valid && l1[e].line == line) return e;
    return -1;
  endfunction

  function automatic void l1_drop(longint unsigned addr);
    int e;
    e = l1_find(addr >> LineOffW);
    if (e >= 0) l1[e].valid = 0;
  endfunction

  // write-through: a store updates a held line and allocates nothing
  function automatic void l1_store(longint unsigned addr, logic [DataW-1:0] data,
                                   logic [StrbW-1:0] strb);
    int e;
    int unsigned beat;
    e = l1_find(addr >> LineOffW);
    if (e < 0 || l1[e].pending) return;
    beat = int'((addr >> 4) % BeatsPerLine);
    for (int b = 0; b < StrbW; b++) if (strb[b]) l1[e].data[8*(StrbW*beat+b)+:8] = data[8*b+:8];
  endfunction

  function automatic void l1_clear();
    for (int e = 0; e < L1Lines; e++) begin
      l1[e].valid   = 0;
      l1[e].pending = 0;
    end
    l1_next = 0;
  endfunction

  function automatic void release_use(int slot);
    if (slot < 0) return;
    if (slots[slot].users > 0) slots[slot].users--;
    if (slots[slot].users == 0 && slots[slot].done) slots[slot].busy = 0;
  endfunction

  // one write beat of up to 8 bytes at its lane
  function automatic void put_write(ref core_req_t req, input int unsigned id,
                                    input longint unsigned addr, input int unsigned size,
                                    input longint unsigned value, input bit lock,
                                    input int unsigned atop);
    int unsigned lane;
    lane = int'(addr & 15);
    req.aw.id = core_id_t'(id);
    req.aw.addr = addr_t'(addr);
    req.aw.len = 8'd0;
    req.aw.size = 3'(size);
    req.aw.burst = BurstIncr;
    req.aw.lock = lock;
    req.aw.cache = 4'b0011;
    req.aw.prot = 3'b000;
    req.aw.user = AtopW'(atop);
    req.w.data = {StrbW{8'hc3}};
    req.w.strb = '0;
    for (int b = 0; b < (1 << size); b++) begin
      req.w.data[8*(lane+b)+:8] = value[8*b+:8];
      req.w.strb[lane+b] = 1'b1;
    end
    req.w.last = 1'b1;
  endfunction

  function automatic void put_read(ref core_req_t req, input int unsigned id, input rec_t rec,
                                   input bit fill);
    req.ar.id = core_id_t'(id);
    req.ar.addr = addr_t'(rec.addr);
    req.ar.len = 8'd0;
    req.ar.size = 3'(rec.size);
    req.ar.burst = BurstIncr;
    if (fill) begin
      req.ar.addr =
          addr_t'(wrap_fill(rec.addr) ? (rec.addr & ~64'hf) : (rec.addr & ~64'(LineBytes - 1)));
      req.ar.len = 8'(BeatsPerLine - 1);
      req.ar.size = 3'd4;
      req.ar.burst = wrap_fill(rec.addr) ? BurstWrap : BurstIncr;
    end
    req.ar.lock  = rec.kind == KindLr;
    req.ar.cache = 4'b0011;
    req.ar.prot  = 3'b000;
    req.ar_valid = 1'b1;
  endfunction

  function automatic void start_op(op_e kind, int unsigned retire);
    op_active = 1;
    op_kind = kind;
    op_aw_done = 0;
    op_w_done = 0;
    op_retire = retire;
    sc_done = 0;
  endfunction

  // one beat of a store, unwritten lanes carry a fixed filler
  function automatic void build_store(ref core_req_t req, input longint unsigned index,
                                      input bit merge);
    rec_t rec;
    int unsigned lane;
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    rec  = trace.recs[index];
    data = {StrbW{8'hc3}};
    strb = '0;
    lane = int'(rec.addr & 15);
    for (int b = 0; b < (1 << rec.size); b++) begin
      data[8*(lane+b)+:8] = rec.data[8*b+:8];
      strb[lane+b] = 1'b1;
    end
    if (merge) begin
      rec  = trace.recs[index+1];
      lane = int'(rec.addr & 15);
      for (int b = 0; b < (1 << rec.size); b++) begin
        data[8*(lane+b)+:8] = rec.data[8*b+:8];
        strb[lane+b] = 1'b1;
      end
    end
    req.aw.id = core_id_t'(0);
    req.aw.addr = addr_t'(merge ? (rec.addr & ~64'hf) : trace.recs[index].addr);
    req.aw.len = 8'd0;
    req.aw.size = merge ? 3'd4 : 3'(trace.recs[index].size);
    req.aw.burst = BurstIncr;
    req.aw.lock = 1'b0;
    req.aw.cache = 4'b0011;
    req.aw.prot = 3'b000;
    req.aw.user = '0;
    req.w.data = data;
    req.w.strb = strb;
    req.w.last = 1'b1;

    // planned upset of this core's store stream
    if (fault_kind[CoreIdx] inside {FaultAddr, FaultData, FaultStrb, FaultAttr} &&
        (fault_armed[CoreIdx] || fault_every[CoreIdx]) && index >= fault_point[CoreIdx] &&
        count < ctrl_i.limit) begin
      case (fault_kind[CoreIdx])
        FaultAddr: req.aw.addr[fault_bit[CoreIdx]%24] ^= 1'b1;
        FaultData: begin
          int unsigned lane_bit;
          lane_bit = 8 * int'(trace.recs[index].addr & 15) +
                     (fault_bit[CoreIdx] % (8 * (1 << trace.recs[index].size)));
          req.w.data[lane_bit] ^= 1'b1;
        end
        FaultAttr: begin
          if (fault_bit[CoreIdx] % 9 < 3) req.aw.prot[fault_bit[CoreIdx]%9] ^= 1'b1;
          else if (fault_bit[CoreIdx] % 9 < 7) req.aw.cache[fault_bit[CoreIdx]%9-3] ^= 1'b1;
          else if (fault_bit[CoreIdx] % 9 == 7) req.aw.size[0] ^= 1'b1;
          else req.aw.burst = BurstWrap;
        end
        default:   req.w.strb[fault_bit[CoreIdx]%StrbW] ^= 1'b1;
      endcase
      fault_armed[CoreIdx] = 0;
      ref_model.injected(index);
      $display("[%0d] core %0d: %s flip in store %0d (count %0d)", cycle, CoreIdx,
               fault_kind[CoreIdx].name(), index, count);
    end
  endfunction

  function automatic void check_restore();
    longint unsigned restored;
    restored = rs_words[CkptCountWord];
    if (rs_ptr != CkptWords)
      fail($sformatf("core %0d restored %0d words, expected %0d", CoreIdx, rs_ptr, CkptWords));
    if (!history.exists(restored)) begin
      fail($sformatf("core %0d restored count %0d was never an epoch end", CoreIdx, restored));
    end else begin
      for (int w = 0; w < CkptWords; w++) begin
        if (rs_words[w] != history[restored][w]) begin
          fail($sformatf(
               "core %0d restore word %0d = 0x%0h, checkpoint at %0d has 0x%0h",
               CoreIdx,
               w,
               rs_words[w],
               restored,
               history[restored][w]
               ));
          break;
        end
      end
    end
    if (ref_model.fault_pending && rs_words[CkptPosWord] > ref_model.fault_bound)
      fail($sformatf(
           "core %0d restored position %0d, past the faulty epoch start %0d",
           CoreIdx,
           rs_words[CkptPosWord],
           ref_model.fault_bound
           ));
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni || core_reset[CoreIdx]) begin
      core_req_t idle;
      state = StIdle;
      count = 0;
      pos = 0;
      idle = '0;
      idle.r_ready = 1'b1;
      idle.b_ready = 1'b1;
      req_q <= idle;
      ctl_q <= '0;
      sink_b = 0;
      owed_b.delete();
      owed_b_pos.delete();
      shape_beats.delete();
      shape_resp.delete();
      shape_used.delete();
      read_shape_used.delete();
      aw_wait = 0;
      w_wait = 0;
      cut_on = 0;
      cut_held[CoreIdx] = 0;
      op_active = 0;
      irq_pend = 0;
      marker_at[CoreIdx].delete();
      hung[CoreIdx] = 0;
      frozen[CoreIdx] = 0;
      marker_wait = 0;
      limit_quiet = 0;
      irq_taken[CoreIdx].delete();
      ck_active  = 0;
      next_slot  = 0;
      stall_left = 0;
      stall_next = 0;
      for (int s = 0; s < MaxSlots; s++) slots[s].busy = 0;
      reads.delete();
      l1_clear();
      history.delete();
    end else begin
      core_req_t req;
      ctrl_in_t ctl;
      int unsigned retired;
      req = req_q;
      ctl = ctl_q;
      ctl.marker = 1'b0;

      // handshakes of the last cycle
      if (req.ar_valid && core_rsp_i.ar_ready) req.ar_valid = 1'b0;
      if (req.aw_valid && core_rsp_i.aw_ready) begin
        req.aw_valid = 1'b0;
        op_aw_done   = 1;
      end
      if (req.w_valid && core_rsp_i.w_ready) begin
        if (shape_beats.size() > 0) begin
          req.w = shape_beats.pop_front();
        end else begin
          req.w_valid = 1'b0;
          op_w_done   = 1;
        end
        if (cut_on) begin
          cut_left--;
          if (cut_left == 0) begin
            cut_on = 0;
            cut_held[CoreIdx] = req.w_valid;
            req.w_valid = 1'b0;
          end
        end
        if (!IsChecker && state != StHalted && !ctrl_i.halt && count >= ctrl_i.limit)
          fail($sformatf(
               "core %0d write beat accepted at count %0d with limit %0d",
               CoreIdx,
               count,
               ctrl_i.limit
               ));
      end
      // a write's AW or first W beat presented late, also after a halt, because AXI lets no
      // manager abandon a write whose other channel was presented
      if (aw_wait > 0) begin
        aw_wait--;
        if (aw_wait == 0) req.aw_valid = 1'b1;
      end
      if (w_wait > 0) begin
        w_wait--;
        if (w_wait == 0) req.w_valid = 1'b1;
      end

      if (ctl.ckpt_valid && ctrl_i.ckpt_ready) begin
        ctl.ckpt_valid = 1'b0;
        ck_ptr++;
        if (ck_ptr == CkptWords) begin
          ck_active = 0;
          if (ended_at == 0) ref_model.first_stream_done(IsChecker);
        end
      end

      // responses
      if (core_rsp_i.r_valid && req.r_ready && core_rsp_i.r.id == core_id_t'(MaxSlots)) begin
        if (probe_done[CoreIdx] != 1)
          fail($sformatf("core %0d got R for its probe id with no probe outstanding", CoreIdx));
        else if (core_rsp_i.r.resp != RespDecErr || !core_rsp_i.r.last)
          fail($sformatf(
               "core %0d probe at 0x%0h before configuration got %s (last %0b), expected DECERR",
               CoreIdx,
               probe_addr[CoreIdx],
               core_rsp_i.r.resp.name(),
               core_rsp_i.r.last
               ));
        probe_done[CoreIdx] = 2;
      end else if (core_rsp_i.r_valid && req.r_ready) begin
        int unsigned s;
        s = int'(core_rsp_i.r.id);
        if (s >= MaxSlots || !slots[s].busy) begin
          fail($sformatf("core %0d got R for idle id %0d", CoreIdx, core_rsp_i.r.id));
        end else begin
          if (slots[s].shaped && !slots[s].sink && core_rsp_i.r.resp != slots[s].expect_resp &&
              !ref_model.fault_pending)
            fail($sformatf(
                 "core %0d shaped read id %0d beat %0d got %s, expected %s",
                 CoreIdx,
                 s,
                 slots[s].beats,
                 core_rsp_i.r.resp.name(),
                 slots[s].expect_resp.name()
                 ));
          if (!slots[s].sink) begin
            int unsigned beat;
            beat = (slots[s].first + slots[s].beats) % BeatsPerLine;
            slots[s].data[DataW*beat+:DataW] = core_rsp_i.r.data;
            if (slots[s].beats == 0 || core_rsp_i.r.resp != RespOkay)
              slots[s].resp = core_rsp_i.r.resp;
            if (core_rsp_i.r.last != (slots[s].beats + 1 == slots[s].len))
              fail($sformatf(
                   "core %0d read id %0d beat %0d of %0d has last %0b",
                   CoreIdx,
                   s,
                   slots[s].beats,
                   slots[s].len,
                   core_rsp_i.r.last
                   ));
          end
          slots[s].beats++;
          if (core_rsp_i.r.last) begin
            if (slots[s].sink) begin
              slots[s].busy = 0;
            end else begin
              slots[s].done = 1;

              // a fill lands in its own entry only, which may have been reused since
              if (slots[s].fill) begin
                for (int e = 0; e < L1Lines; e++) begin
                  if (l1[e].valid && l1[e].pending && l1[e].slot == s &&
                      l1[e].line == slots[s].line) begin
                    l1[e].pending = 0;
                    l1[e].data = slots[s].data;
                    if (slots[s].resp != RespOkay) l1[e].valid = 0;
                  end
                end
              end
              if (slots[s].users == 0) slots[s].busy = 0;
            end
          end
        end
      end
      if (core_rsp_i.b_valid && req.b_ready) begin
        if (sink_b > 0) begin
          sink_b--;
        end else if (owed_b.size() > 0) begin
          b_kind_e kind;
          longint unsigned at;
          kind = owed_b.pop_front();
          at   = owed_b_pos.pop_front();
          if (kind == BShape) begin
            axi_resp_e want;
            want = shape_resp.pop_front();

            // the block takes every beat of a write, refused or not, before its B
            if (owed_b.size() == 0 && op_active && !op_w_done)
              fail($sformatf(
                   "core %0d got B of the shaped write at position %0d before its last W beat",
                   CoreIdx,
                   at
                   ));
            if (core_rsp_i.b.resp != want && !ref_model.fault_pending)
              fail($sformatf(
                   "core %0d shaped write at position %0d got %s, expected %s",
                   CoreIdx,
                   at,
                   core_rsp_i.b.resp.name(),
                   want.name()
                   ));
          end
          if (kind == BAmoStore && op_active && op_kind == OpAmo) begin
            slots[op_slot].done = 1;
            slots[op_slot].resp = core_rsp_i.b.resp;
          end
          if (kind == BSc) begin
            sc_done = 1;
            sc_resp = core_rsp_i.b.resp;
            if (!(core_rsp_i.b.resp inside {RespOkay, RespExOkay}) && !ref_model.fault_pending &&
                !error_expected(
                    at, core_rsp_i.b.resp
                ))
              fail($sformatf(
                   "core %0d store-conditional got response %s", CoreIdx, core_rsp_i.b.resp.name()
                   ));
          end else if (kind != BShape && core_rsp_i.b.resp != RespOkay && !ref_model.fault_pending && !error_expected(
                  at, core_rsp_i.b.resp
              )) begin
            fail($sformatf(
                 "core %0d %s got response %s",
                 CoreIdx,
                 kind inside {BAmo, BAmoStore} ? "atomic" : "store",
                 core_rsp_i.b.resp.name()
                 ));
          end
        end else begin
          fail($sformatf("core %0d got B with no store outstanding", CoreIdx));
        end
      end

      // halt, restore and restart
      if (ctrl_i.halt && state != StHalted && state != StIdle) begin
        state = StHalted;
        halted_at = cycle;
        $display("[%0d] core %0d halt: presented ar %0b aw %0b w %0b", cycle, CoreIdx,
                 req.ar_valid, req.aw_valid, req.w_valid);

        // a presented request stays presented until it is accepted (K6), and the remaining
        // beats of a shaped burst whose AW was presented still follow
        ctl.ckpt_valid = 1'b0;
        op_active = 0;
        ck_active = 0;
        cut_on = 0;
        if (cut_held[CoreIdx]) begin
          req.w_valid = 1'b1;
          cut_held[CoreIdx] = 0;
        end
        begin
          int unsigned fills;
          fills = 0;
          for (int s = 0; s < MaxSlots; s++) begin
            if (slots[s].busy && !slots[s].done && slots[s].fill) fills++;
            if (slots[s].busy && !slots[s].done) slots[s].sink = 1;
            else slots[s].busy = 0;
            slots[s].users = 0;
          end
          if (fills > fills_at_halt_max[CoreIdx]) fills_at_halt_max[CoreIdx] = fills;
        end
        reads.delete();

        // the replay must not see a discarded store or a fill answered during halt (K7)
        l1_clear();
        sink_b += owed_b.size();
        owed_b.delete();
        owed_b_pos.delete();
        shape_resp.delete();
        ack_delay = $urandom_range(6, 1);
        if (frozen[CoreIdx]) begin
          frozen[CoreIdx] = 0;
          freeze_at[CoreIdx] = 0;
        end
        rs_ptr = 0;
        marker_wait = 0;
        limit_quiet = 0;
        if (!IsChecker) begin
          $display("[%0d] pair %0d halted, main retired %0d, limit %0d", cycle, PairIdx, count,
                   ctrl_i.limit);
          ref_model.rollbacks++;
          ref_model.halt_cycle = cycle;
          ref_model.halted = 1;
        end
      end
      if (state == StHalted) begin
        if (ack_delay > 0) ack_delay--;
        ctl.halt_ack = (ack_delay == 0) && ctrl_i.halt && !hung[CoreIdx];
        if (ctrl_i.restore_valid) begin
          if (rs_ptr < CkptWords) rs_words[rs_ptr] = ctrl_i.restore_data;
          rs_ptr++;
        end
        if (ctrl_i.restart) begin
          ref_model.restart_seen(IsChecker, rs_ptr);
          if (rs_ptr == 0) begin
            // no restore words: the core goes on from its reset state (K9)
            if (count != 0 || pos != 0)
              fail($sformatf(
                   "core %0d restarted with no restore words after retiring %0d instructions",
                   CoreIdx,
                   count
                   ));
            restored_at[CoreIdx] = count;
            ended_at = count;
          end else begin
            check_restore();
            for (int r = 1; r < NumRegs; r++) regs[r] = rs_words[r-1];
            count = rs_words[CkptCountWord];
            pos = rs_words[CkptPosWord];
            restored_at[CoreIdx] = count;
            stores_done = rs_words[CkptStoresWord];
            loads_done = rs_words[CkptLoadsWord];

            shape_rewind(pos);

            // taken interrupts after the checkpoint are undone
            while (irq_taken[CoreIdx].size() > rs_words[CkptIrqWord])
            void'(irq_taken[CoreIdx].pop_back());
          end

          // a delivered interrupt not yet taken is dropped (K7)
          irq_pend = 0;
          ctl.halt_ack = 1'b0;
          if (req.ar_valid || req.aw_valid || req.w_valid || aw_wait > 0 || w_wait > 0 ||
              shape_beats.size() > 0)
            fail($sformatf(
                 "core %0d restarted with a request presented at halt not accepted", CoreIdx));

          // every owed response came before restart
          for (int s = 0; s < MaxSlots; s++) slots[s].busy = 0;
          sink_b = 0;
          clear_port(req, ctl);
          state = StOpen;
          if (!IsChecker) begin
            longint unsigned took;
            took = cycle - ref_model.halt_cycle + 1;
            ref_model.restarts++;
            ref_model.halted = 0;
            if (took > ref_model.restart_max) ref_model.restart_max = int'(took);
            if (took > RestartLimit)
              fail($sformatf("pair %0d restarted %0d cycles after detection", PairIdx, took));
            ref_model.fault_pending = 0;
            ref_model.fault_first   = 0;
          end
        end
      end

      // interrupt delivery (K10 to K12), after a restart of the same cycle, which keeps it
      if (ctrl_i.irq_valid) begin
        if (state == StHalted && halted_at == cycle) begin
          // a delivery decided before the halt arrives with it and is dropped (K7)
          $display("[%0d] core %0d drops interrupt %0d delivered with the halt", cycle, CoreIdx,
                   ctrl_i.irq_id);
        end else if (state == StIdle || state == StHalted) begin
          fail($sformatf(
               "core %0d interrupt %0d delivered while %s",
               CoreIdx,
               ctrl_i.irq_id,
               state == StIdle ? "not running" : "halted"
               ));
        end else begin
          longint unsigned presented;
          presented = count;
          foreach (reads[r])
          if (reads[r].port && count_at(reads[r].index) + 1 > presented)
            presented = count_at(reads[r].index) + 1;
          if (op_active && count + op_retire > presented) presented = count + op_retire;
          if (irq_pend)
            fail($sformatf(
                 "core %0d interrupt %0d delivered while interrupt %0d at count %0d is not taken",
                 CoreIdx,
                 ctrl_i.irq_id,
                 irq_pend_id,
                 irq_pend_count
                 ));
          else if (ctrl_i.irq_count < presented)
            fail($sformatf(
                 "core %0d interrupt %0d delivered for count %0d, the core has retired %0d and presented up to %0d",
                 CoreIdx,
                 ctrl_i.irq_id,
                 ctrl_i.irq_count,
                 count,
                 presented
                 ));
          irq_pend = 1;
          irq_pend_id = int'(ctrl_i.irq_id);
          irq_pend_count = ctrl_i.irq_count;
        end
      end

      if (state == StOpen || state == StEnded) ref_model.limit_seen(IsChecker, ctrl_i.limit);

      // start after configuration
      if (state == StIdle && core_run[CoreIdx]) begin
        trace = traces[PairIdx];
        ref_model = refs[PairIdx];
        start_program();
        clear_port(req, ctl);
        state = StOpen;
        stall_next = 0;
        ended_at = 0;
        ref_model.first_begin(IsChecker);
      end

      // probe load in the first cycle out of reset, ahead of any program request
      if (probe_first[CoreIdx] && probe_done[CoreIdx] == 0) begin
        req.ar.id = core_id_t'(MaxSlots);
        req.ar.addr = addr_t'(probe_addr[CoreIdx]);
        req.ar.len = 8'd0;
        req.ar.size = 3'd3;
        req.ar.burst = BurstIncr;
        req.ar.lock = 1'b0;
        req.ar.cache = 4'b0011;
        req.ar.prot = 3'b000;
        req.ar_valid = 1'b1;
        probe_done[CoreIdx] = 1;
      end

      if (state == StOpen || state == StEnded) begin
        bit stalled;
        bit early;

        // checker stalls
        if (IsChecker && stall_left == 0 && stall_next < stall_at[CoreIdx].size() &&
            count >= stall_at[CoreIdx][stall_next]) begin
          stall_left = stall_len;
          stall_next++;
        end
        stalled = stall_left > 0;
        if (stall_left > 0) stall_left--;

        // a hung core stops where it stands, with its reads outstanding
        if (!hung[CoreIdx] && hang_at[CoreIdx] != 0 && count >= hang_at[CoreIdx] &&
            reads_out[CoreIdx] > 0) begin
          hung[CoreIdx] = 1;
          $display("[%0d] core %0d hangs at count %0d with %0d reads outstanding", cycle, CoreIdx,
                   count, reads_out[CoreIdx]);
        end
        if (hung[CoreIdx] || frozen[CoreIdx]) stalled = 1;

        // a write retires once both channels are taken, an atomic at its answer
        retired = 0;
        if (op_active && op_aw_done && op_w_done && !hung[CoreIdx]) begin
          rec_t rec;
          if (pos < trace.n) rec = trace.recs[pos];
          case (op_kind)
            OpStore: begin
              if (!is_device(op_addr)) l1_store(op_addr, op_data, op_strb);
              count += op_retire;
              pos += op_retire;
              stores_done += op_retire;
              retired   = op_retire;
              op_active = 0;
            end
            OpShape: op_active = 0;
            OpIrq: begin
              irq_rec_t taken;
              taken.id = irq_pend_id;
              taken.count = count;
              irq_taken[CoreIdx].push_back(taken);
              $display("[%0d] core %0d took interrupt %0d at count %0d", cycle, CoreIdx,
                       irq_pend_id, count);
              irq_pend = 0;
              count++;
              retired   = 1;
              op_active = 0;
            end
            OpAmo: begin
              if (slots[op_slot].done) begin
                if (slots[op_slot].resp != RespOkay && !ref_model.fault_pending && !error_expected(
                        pos, slots[op_slot].resp
                    ))
                  fail($sformatf(
                       "core %0d atomic %0d at 0x%0h got %s",
                       CoreIdx,
                       pos,
                       rec.addr,
                       slots[op_slot].resp.name()
                       ));
                else if (rec.rd != 0 && rec.op[5:4] != 2'b01 && load_value(
                        slots[op_slot].data, rec
                    ) != rec.rdval && !ref_model.fault_pending && !value_free(
                        rec
                    ) && slots[op_slot].resp == RespOkay)
                  fail($sformatf(
                       "core %0d atomic %0d at 0x%0h returned 0x%0h, log has 0x%0h",
                       CoreIdx,
                       pos,
                       rec.addr,
                       load_value(
                           slots[op_slot].data, rec
                       ),
                       rec.rdval
                       ));
                release_use(op_slot);
                stores_done++;
                apply(rec);
                retired   = 1;
                op_active = 0;
              end
            end
            default: begin
              if (sc_done) begin
                if ((sc_resp == RespExOkay) != (rec.aux != 0) && !ref_model.fault_pending &&
                    !value_free(
                        rec
                    ) && !error_expected(
                        pos, sc_resp
                    ))
                  fail($sformatf(
                       "core %0d store-conditional %0d at 0x%0h got %s, the log has it %s",
                       CoreIdx,
                       pos,
                       rec.addr,
                       sc_resp.name(),
                       rec.aux != 0 ? "succeed" : "fail"
                       ));
                if (rec.aux != 0) stores_done++;
                apply(rec);
                retired   = 1;
                op_active = 0;
              end
            end
          endcase
        end

        // retire in order, two per cycle
        while (!stalled && retired < 2 && state == StOpen && count < ctrl_i.limit && !op_active) begin
          if (irq_pend && count == irq_pend_count) break;
          if (upset_due()) break;
          if (pos >= trace.n) begin
            if (wfi_end) break;
            count++;
            pos++;
            retired++;
          end else begin
            rec_t rec;
            rec = trace.recs[pos];
            if (rec.kind inside {KindStore, KindAmo, KindSc}) break;
            if (is_read(rec)) begin
              read_t head;
              logic [LineW-1:0] data;
              axi_resp_e got;
              axi_resp_e want;
              if (reads.size() == 0 || reads[0].index != pos) break;
              head = reads[0];
              if (head.slot >= 0 && !slots[head.slot].done) break;
              data = (head.slot >= 0) ? slots[head.slot].data : head.data;
              got  = (head.slot >= 0) ? slots[head.slot].resp : RespOkay;
              want = (rec.kind == KindLr) ? RespExOkay : RespOkay;
              if (got != want && !error_expected(pos, got))
                fail($sformatf(
                     "core %0d %s %0d at 0x%0h got %s, expected %s",
                     CoreIdx,
                     rec.kind == KindLr ? "load-reserved" : "load",
                     pos,
                     rec.addr,
                     got.name(),
                     want.name()
                     ));
              else if (rec.rd != 0 && load_value(
                      data, rec
                  ) != rec.rdval && !ref_model.fault_pending && !value_free(
                      rec
                  ) && got == want)
                fail($sformatf(
                     "core %0d load %0d at 0x%0h returned 0x%0h, log has 0x%0h%s",
                     CoreIdx,
                     pos,
                     rec.addr,
                     load_value(
                         data, rec
                     ),
                     rec.rdval,
                     head.slot < 0 ? " (L1 hit)" : ""
                     ));
              release_use(head.slot);
              void'(reads.pop_front());
              loads_done++;
            end
            apply(rec);
            retired++;
          end
        end

        // epoch end at the limit, or in wfi under a close request
        early = marker_armed[CoreIdx] && pos > 0 &&
            ((marker_gap[CoreIdx] != 0 && count + marker_gap[CoreIdx] == ctrl_i.limit) ||
             (marker_count[CoreIdx] != 0 && count >= marker_count[CoreIdx] &&
              count < ctrl_i.limit));

        // a core may send its marker some cycles after it reaches the limit
        if (state == StOpen && count == ctrl_i.limit && !early &&
            marker_wait < marker_delay[CoreIdx])
          marker_wait++;
        else if (state == StOpen && !ck_active && !hung[CoreIdx] &&
            (count == ctrl_i.limit || early ||
             (wfi_end && count >= trace.n && ctrl_i.close_req))) begin
          marker_wait = 0;
          if (early) begin
            marker_armed[CoreIdx] = 0;
            ref_model.injected(pos - 1);
            $display("[%0d] core %0d: marker upset at count %0d, limit %0d", cycle, CoreIdx, count,
                     ctrl_i.limit);
          end
          ctl.marker = 1'b1;
          snapshot(ck_words);
          ended_at = count;
          history[ended_at] = ck_words;
          marker_at[CoreIdx].push_back(count);
          if (fault_kind[CoreIdx] == FaultCkpt && (fault_armed[CoreIdx] || fault_every[CoreIdx]) &&
              count >= fault_point[CoreIdx]) begin
            ck_words[fault_bit[CoreIdx]%CkptWords][fault_bit[CoreIdx]%64] ^= 1'b1;
            fault_armed[CoreIdx] = 0;
            if (count == 0) ref_model.injected_first();
            else ref_model.injected(pos - 1);
            $display("[%0d] core %0d: checkpoint flip at count %0d", cycle, CoreIdx, count);
          end
          ref_model.marker(IsChecker, pos, budget[PairIdx]);
          ck_active = 1;
          ck_ptr = 0;
          state = StEnded;
          limit_quiet = 3;
        end

        // ignore the limit until the cycle after the marker has passed, because it still shows
        // the ended epoch's limit, which lies above the count after an end in wfi
        if (state == StEnded) begin
          if (limit_quiet > 0) limit_quiet--;
          else if (ctrl_i.limit > count) state = StOpen;
        end

        // a frozen core stops in front of its next request
        if (!frozen[CoreIdx] && freeze_at[CoreIdx] != 0 && count >= freeze_at[CoreIdx] &&
            !op_active && state == StOpen) begin
          frozen[CoreIdx] = 1;
          stalled = 1;
          ref_model.injected(pos);
          $display("[%0d] core %0d stops at count %0d with %0d reads outstanding", cycle, CoreIdx,
                   count, reads_out[CoreIdx]);
        end

        // checkpoint stream
        if (ck_active && !ctl.ckpt_valid && !hung[CoreIdx] && !chance(ckpt_gap_pct)) begin
          ctl.ckpt_valid = 1'b1;
          ctl.ckpt_data  = ck_words[ck_ptr];
        end

        // the oldest instruction: handler store, store, atomic or exclusive
        if (!stalled && !op_active && state == StOpen && count < ctrl_i.limit &&
            irq_pend && count == irq_pend_count) begin
          logic [DataW-1:0] record;
          longint unsigned slot_addr;
          slot_addr = ref_model.win_base + IrqLogOffset +
              IrqRecordBytes * irq_taken[CoreIdx].size();
          record = {64'(irq_pend_id), 64'(count)};
          put_write(req, 0, slot_addr, 4, 0, 1'b0, 0);
          req.w.data   = record;
          req.w.strb   = '1;
          req.aw_valid = 1'b1;
          req.w_valid  = 1'b1;
          start_op(OpIrq, 1);
          owed_b.push_back(BStore);
          owed_b_pos.push_back(pos);
        end else if (!stalled && !op_active && (state == StOpen || writes_at_limit) &&
                     pos < trace.n && !(irq_pend && count == irq_pend_count) && !upset_due() &&
                     (count < ctrl_i.limit ||
                      (writes_at_limit && count == ctrl_i.limit && trace.recs[pos].kind == KindStore)) &&
                     trace.recs[pos].kind inside {KindStore, KindAmo, KindSc}) begin
          rec_t rec;
          rec = trace.recs[pos];
          if (rec.kind inside {KindStore, KindSc} && shape_find(pos) >= 0) begin
            int k;
            k = shape_find(pos);
            shape_used[k] = 1;
            req.aw = shaped_writes[PairIdx][k].aw;
            req.w = shaped_writes[PairIdx][k].w[0];
            for (int b = 1; b < shaped_writes[PairIdx][k].beats; b++)
            shape_beats.push_back(shaped_writes[PairIdx][k].w[b]);
            l1_drop(longint'(req.aw.addr));
            l1_drop(longint'(req.aw.addr) + LineBytes);
            start_op(shaped_writes[PairIdx][k].replace ? OpStore : OpShape,
                     shaped_writes[PairIdx][k].replace ? 1 : 0);
            owed_b.push_back(BShape);
            owed_b_pos.push_back(pos);
            shape_resp.push_back(shaped_writes[PairIdx][k].resp);
          end else if (rec.kind == KindStore) begin
            bit merge;
            merge = merge_stores && pos + 1 < trace.n && count + 1 < ctrl_i.limit &&
                    trace.recs[pos+1].kind == KindStore && !is_device(rec.addr) &&
                !(irq_pend && count + 1 == irq_pend_count) &&
                (trace.recs[pos+1].addr >> 4) == (rec.addr >> 4);
            build_store(req, pos, merge);
            start_op(OpStore, merge ? 2 : 1);
            owed_b.push_back(BStore);
            owed_b_pos.push_back(pos);
          end else if (rec.kind == KindAmo) begin
            int s;
            s = free_slot();
            put_write(req, s, rec.addr, rec.size, rec.data, 1'b0, rec.op);

            // AtomicCompare: the compare value at the address, the swap value in the other half
            if (rec.op == 6'b110001) begin
              int unsigned lane;
              lane = int'(rec.addr & 15) ^ (1 << rec.size);
              req.aw.size = 3'(rec.size + 1);
              for (int b = 0; b < (1 << rec.size); b++) begin
                req.w.data[8*(int'(rec.addr&15)+b)+:8] = rec.rdval[8*b+:8];
                req.w.data[8*(lane+b)+:8] = rec.data[8*b+:8];
                req.w.strb[lane+b] = 1'b1;
              end
            end
            take_slot(s, 0, rec.addr);
            l1_drop(rec.addr);
            op_slot = s;
            start_op(OpAmo, 1);
            owed_b.push_back((rec.op[5:4] == 2'b01) ? BAmoStore : BAmo);
            owed_b_pos.push_back(pos);
          end else begin
            put_write(req, 0, rec.addr, rec.size, rec.data, 1'b1, 0);
            l1_drop(rec.addr);
            start_op(OpSc, 1);
            owed_b.push_back(BSc);
            owed_b_pos.push_back(pos);
          end
          req.aw_valid = aw_lag == 0;
          req.w_valid = w_lag == 0;
          aw_wait = aw_lag;
          w_wait = w_lag;
          if (split_at[CoreIdx] != 0 && count == split_at[CoreIdx] && op_kind == OpStore) begin
            req.aw_valid = 1'b1;
            req.w_valid = split_lag[CoreIdx] == 0;
            aw_wait = 0;
            w_wait = split_lag[CoreIdx];
            split_at[CoreIdx] = 0;
          end
          if (cut_at[CoreIdx] != 0 && count == cut_at[CoreIdx] &&
              op_kind inside {OpStore, OpAmo}) begin
            cut_at[CoreIdx] = 0;
            cut_left = cut_beats[CoreIdx];
            cut_on = cut_left > 0;
            cut_held[CoreIdx] = cut_left == 0;
            req.aw_valid = 1'b1;
            req.w_valid = cut_left > 0;
            aw_wait = 0;
            w_wait = 0;
            ref_model.injected(pos);
            $display("[%0d] core %0d cuts its write at count %0d after %0d W beats", cycle,
                     CoreIdx, count, cut_left);
          end
          op_addr = longint'(req.aw.addr);
          op_data = req.w.data;
          op_strb = shape_beats.size() > 0 || op_kind == OpShape ? '0 : req.w.strb;
        end

        // reads ahead of retirement within the limit, never past a write or
        // an interrupt; a device read or load-reserved only as the oldest
        if (!stalled && !req.ar_valid && !op_active) begin
          if (issue_next < pos) issue_next = pos;
          forever begin
            rec_t rec;
            if (!(issue_next < trace.n && issue_next < pos + lookahead && count_at(
                    issue_next
                ) < ctrl_i.limit && !(irq_pend && count_at(
                    issue_next
                ) >= irq_pend_count)))
              break;
            rec = trace.recs[issue_next];
            if (rec.kind == KindOther) begin
              issue_next++;
            end else if (!is_read(rec)) begin
              break;
            end else if (l1_on && !in_order(rec)) begin
              int e;
              read_t entry;
              entry.index = issue_next;
              entry.slot = -1;
              entry.port = 0;
              e = l1_find(rec.addr >> LineOffW);
              if (e >= 0 && !l1[e].pending) begin
                l1_hits[CoreIdx]++;
                entry.data = l1[e].data;
                reads.push_back(entry);
                issue_next++;
              end else if (e >= 0) begin
                entry.slot = int'(l1[e].slot);
                slots[l1[e].slot].users++;
                reads.push_back(entry);
                issue_next++;
              end else begin
                int s;
                s = free_slot();
                if (s < 0) break;

                // the entry is taken in program order, so both cores' L1s evolve alike
                take_slot(s, 1, rec.addr);
                l1_fills[CoreIdx]++;
                l1[l1_next].valid = 1;
                l1[l1_next].pending = 1;
                l1[l1_next].slot = s;
                l1[l1_next].line = rec.addr >> LineOffW;
                l1_next = (l1_next + 1) % L1Lines;
                entry.slot = s;
                entry.port = 1;
                reads.push_back(entry);
                put_read(req, s, rec, 1'b1);
                issue_next++;
                break;
              end
            end else begin
              int s;
              read_t entry;
              s = free_slot();
              if (s < 0 || (in_order(rec) && !(issue_next == pos && slots_idle()))) break;

              // a shaped read ahead of the load keeps the slot until its last beat and is not
              // retired
              if (!in_order(
                      rec
                  ) && read_shape_find(
                      issue_next
                  ) >= 0 && !shaped_reads[PairIdx][read_shape_find(
                      issue_next
                  )].replace) begin
                int k;
                k = read_shape_find(issue_next);
                read_shape_used[k] = 1;
                take_slot(s, 0, rec.addr);
                slots[s].users = 0;
                slots[s].shaped = 1;
                slots[s].expect_resp = shaped_reads[PairIdx][k].resp;
                slots[s].len = int'(shaped_reads[PairIdx][k].ar.len) + 1;
                put_read(req, s, rec, 1'b0);
                req.ar = shaped_reads[PairIdx][k].ar;
                req.ar.id = core_id_t'(s);
                break;
              end
              take_slot(s, 0, rec.addr);
              if (rec.kind == KindLr) l1_drop(rec.addr);
              entry.index = issue_next;
              entry.slot  = s;
              entry.port  = 1;
              reads.push_back(entry);
              put_read(req, s, rec, 1'b0);
              if (read_shape_applies(rec, issue_next)) begin
                int k;
                k = read_shape_find(issue_next);
                read_shape_used[k] = 1;
                req.ar = shaped_reads[PairIdx][k].ar;
                req.ar.id = core_id_t'(s);
                slots[s].shaped = 1;
                slots[s].expect_resp = shaped_reads[PairIdx][k].resp;
                slots[s].len = int'(req.ar.len) + 1;
                slots[s].first = int'((longint'(req.ar.addr) >> 4) % BeatsPerLine);
              end
              if (fault_kind[CoreIdx] == FaultRead && fault_armed[CoreIdx] &&
                  issue_next >= fault_point[CoreIdx]) begin
                req.ar.addr[fault_bit[CoreIdx]%24] ^= 1'b1;
                fault_armed[CoreIdx] = 0;
                ref_model.injected(issue_next);
                $display("[%0d] core %0d: address flip in read %0d", cycle, CoreIdx, issue_next);
              end
              issue_next++;
              break;
            end
          end
        end
      end

      // response backpressure
      fills_out[CoreIdx] = 0;
      reads_out[CoreIdx] = 0;
      for (int s = 0; s < MaxSlots; s++) begin
        if (slots[s].busy && !slots[s].done && !slots[s].sink) reads_out[CoreIdx]++;
        if (slots[s].busy && slots[s].fill && !slots[s].done && !slots[s].sink)
          fills_out[CoreIdx]++;
      end

      // responses are never held back (K8)
      req.r_ready = 1'b1;
      req.b_ready = 1'b1;
      ctl.retired = count_t'(count);
      if (state != StHalted && !(ctrl_i.halt && state != StIdle)) ctl.halt_ack = 1'b0;
      req_q <= req;
      ctl_q <= ctl;
    end
  end

endmodule
