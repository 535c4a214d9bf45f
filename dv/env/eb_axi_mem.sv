module eb_axi_mem
  import eb_pkg::*;
  import eb_env_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  mgr_req_t mgr_req_i,
    output mgr_rsp_t mgr_rsp_o
);

  typedef struct {
    mgr_ax_t          ax;
    int unsigned      beat;
    logic [StrbW-1:0] strobes;
    bit               error;
    longint unsigned  due;
    logic [DataW-1:0] dev_data;
    int unsigned      generation;
  } burst_t;

  typedef struct {
    mgr_id_t         id;
    axi_resp_e       resp;
    longint unsigned due;
    longint unsigned last_w;
  } bresp_t;

  burst_t          aw_q          [       $];
  axi_w_t          w_q           [       $];
  bresp_t          b_q           [       $];
  burst_t          ar_q          [       $];
  int              r_cur;
  mgr_rsp_t        rsp_q;

  // measurements
  longint unsigned w_beats;
  longint unsigned w_beats_pair  [NumPairs];
  longint unsigned bytes_pair    [NumPairs];
  longint unsigned writes_out;
  longint unsigned reads_out;
  longint unsigned writes_out_max;
  longint unsigned reads_out_max;
  longint unsigned pair_reads_out[NumPairs];
  longint unsigned pair_reads_out_max[NumPairs];
  longint unsigned last_activity;

  // longest time from a burst's last W beat to its B, since the test last cleared it
  longint unsigned b_latency_max;
  longint unsigned b_last_w;

  assign mgr_rsp_o = rsp_q;

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic longint unsigned beat_addr(mgr_ax_t ax, int unsigned beat);
    longint unsigned start;
    longint unsigned bytes;
    start = longint'(ax.addr) & ~64'hf;
    if (ax.burst == BurstWrap) begin
      bytes = 16 * (longint'(ax.len) + 1);
      return (start & ~(bytes - 1)) | ((start + 16 * beat) & (bytes - 1));
    end
    return start + 16 * beat;
  endfunction

  function automatic void check_ax(mgr_ax_t ax, string kind);
    if (ax.size != 3'd4 && ax.len != 0)
      fail($sformatf("manager %s burst of size %0d at 0x%0h", kind, ax.size, ax.addr));
    if (!(ax.burst inside {BurstIncr, BurstWrap}))
      fail($sformatf("manager %s burst type %0d at 0x%0h", kind, ax.burst, ax.addr));
    if (ax.len > 3) fail($sformatf("manager %s burst of %0d beats", kind, ax.len + 1));
    if (ax.burst == BurstIncr && ((ax.addr & 40'h30) + 16 * ax.len) > 48)
      fail($sformatf("manager %s burst at 0x%0h len %0d crosses a line", kind, ax.addr, ax.len));
  endfunction

  // pick the oldest due entry whose id has no older entry
  // beats the test answers with SLVERR, each once when mgr_slverr_once is set
  function automatic bit slverr_beat(longint unsigned addr);
    foreach (mgr_slverr_addr[k]) begin
      if (mgr_slverr_addr[k] == (addr & ~64'hf)) begin
        if (mgr_slverr_once) mgr_slverr_addr.delete(k);
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic int pick_b();
    if (mgr_hold_b) return -1;
    for (int i = 0; i < b_q.size(); i++) begin
      bit older;
      older = 0;
      for (int j = 0; j < i; j++) if (b_q[j].id == b_q[i].id) older = 1;
      if (!older && b_q[i].due <= cycle && (i == b_q.size() - 1 || !chance(30))) return i;
    end
    return -1;
  endfunction

  function automatic int pick_r();
    if (mgr_hold_r) return -1;
    for (int i = 0; i < ar_q.size(); i++) begin
      bit older;
      longint unsigned addr;
      older = 0;
      for (int j = 0; j < i; j++) if (ar_q[j].ax.id == ar_q[i].ax.id) older = 1;
      addr = longint'(ar_q[i].ax.addr);
      if (is_device(addr) && devices.held(addr, ar_q[i].generation)) continue;
      if (!older && ar_q[i].due <= cycle && (i == ar_q.size() - 1 || !chance(30))) return i;
    end
    return -1;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      ar_q.delete();
      r_cur = -1;
      rsp_q <= '0;
      writes_out = 0;
      reads_out  = 0;
      for (int p = 0; p < NumPairs; p++) pair_reads_out[p] = 0;
      b_latency_max = 0;
    end else begin
      mgr_rsp_t rsp;
      rsp = rsp_q;

      // requests
      if (mgr_req_i.aw_valid && rsp.aw_ready) begin
        burst_t entry;
        check_ax(mgr_req_i.aw, "write");
        entry.ax = mgr_req_i.aw;
        entry.beat = 0;
        entry.due = 0;
        entry.strobes = '0;
        entry.error = 0;
        aw_q.push_back(entry);
        writes_out++;
        if (writes_out > MgrWrites) fail($sformatf("%0d manager writes outstanding", writes_out));
        if (writes_out > writes_out_max) writes_out_max = writes_out;
        last_activity = cycle;
      end
      if (mgr_req_i.w_valid && rsp.w_ready) begin
        w_q.push_back(mgr_req_i.w);
        w_beats++;
        last_activity = cycle;
      end
      if (mgr_req_i.ar_valid && rsp.ar_ready) begin
        burst_t entry;
        check_ax(mgr_req_i.ar, "read");
        entry.ax   = mgr_req_i.ar;
        entry.beat = 0;
        entry.due  = cycle + $urandom_range(mgr_lat_max, 1);

        // a device read is served in the order it is issued
        if (is_device(longint'(mgr_req_i.ar.addr)) && devices.regs_on) begin
          devices.register_issue(longint'(mgr_req_i.ar.addr));
          if (devices.read_latency != 0) entry.due = cycle + devices.read_latency;
        end else if (is_device(longint'(mgr_req_i.ar.addr))) begin
          if (mgr_req_i.ar.len != 0)
            fail($sformatf(
                 "manager device read at 0x%0h has %0d beats",
                 mgr_req_i.ar.addr,
                 mgr_req_i.ar.len + 1
                 ));
          entry.dev_data = devices.read(longint'(mgr_req_i.ar.addr), mgr_req_i.ar.size);
          entry.generation = devices.generation_of(longint'(mgr_req_i.ar.addr));
          if (devices.read_latency != 0) entry.due = cycle + devices.read_latency;
        end
        ar_q.push_back(entry);
        reads_out++;
        if (reads_out > MgrReads) fail($sformatf("%0d manager reads outstanding", reads_out));
        if (reads_out > reads_out_max) reads_out_max = reads_out;
        pair_reads_out[mgr_req_i.ar.id >> MgrTrkW]++;
        if (pair_reads_out[mgr_req_i.ar.id >> MgrTrkW] > pair_reads_out_max[mgr_req_i.ar.id >> MgrTrkW])
          pair_reads_out_max[mgr_req_i.ar.id >> MgrTrkW] = pair_reads_out[mgr_req_i.ar.id >> MgrTrkW];
        last_activity = cycle;
      end

      // write beats meet their bursts in order
      while (aw_q.size() > 0 && w_q.size() > 0) begin
        axi_w_t beat;
        longint unsigned addr;
        int unsigned pair;
        beat = w_q.pop_front();
        addr = beat_addr(aw_q[0].ax, aw_q[0].beat);
        pair = int'(aw_q[0].ax.id >> MgrTrkW);
        if (pair < NumPairs) begin
          w_beats_pair[pair]++;
          for (int b = 0; b < StrbW; b++) begin
            if (beat.strb[b]) begin
              bytes_pair[pair]++;
              if (refs[pair] != null && !is_device(addr))
                refs[pair].drained(addr + b, beat.data[8*b+:8]);
            end
          end
        end else begin
          fail($sformatf("manager write id 0x%0h names no pair", aw_q[0].ax.id));
        end
        if (is_device(addr)) devices.write(addr, beat.data, beat.strb);
        else memory.write_beat(addr, beat.data, beat.strb);
        if (beat.last != (aw_q[0].beat == aw_q[0].ax.len))
          fail($sformatf(
               "manager write last %0d on beat %0d of %0d",
               beat.last,
               aw_q[0].beat,
               aw_q[0].ax.len + 1
               ));
        aw_q[0].strobes |= beat.strb;
        if (slverr_beat(addr)) aw_q[0].error = 1;

        // a line drains from its first to its last written beat, so only the empty line of a
        // shared atomic that wrote nothing has no strobe set (Atomics)
        if (aw_q[0].beat == aw_q[0].ax.len && aw_q[0].strobes == '0 &&
            !is_shared(longint'(aw_q[0].ax.addr)))
          fail($sformatf(
               "manager write at 0x%0h of %0d beats has no strobe set",
               aw_q[0].ax.addr,
               aw_q[0].ax.len + 1
               ));
        if (aw_q[0].beat == aw_q[0].ax.len) begin
          bresp_t b;
          b.id   = aw_q[0].ax.id;
          b.resp = aw_q[0].error ? mgr_error_resp : RespOkay;
          b.due  = cycle + (mgr_b_lat_min > mgr_lat_max ? mgr_b_lat_min :
                            $urandom_range(mgr_lat_max, mgr_b_lat_min));
          b.last_w = cycle;
          b_q.push_back(b);
          void'(aw_q.pop_front());
        end else begin
          aw_q[0].beat++;
        end
      end

      // responses
      if (rsp.b_valid && mgr_req_i.b_ready) begin
        rsp.b_valid = 1'b0;
        writes_out--;
        if (cycle - b_last_w > b_latency_max) b_latency_max = cycle - b_last_w;
      end
      if (!rsp.b_valid) begin
        int i;
        i = pick_b();
        if (i >= 0) begin
          rsp.b.id = b_q[i].id;
          rsp.b.resp = b_q[i].resp;
          rsp.b_valid = 1'b1;
          b_last_w = b_q[i].last_w;
          b_q.delete(i);
        end
      end
      if (rsp.r_valid && mgr_req_i.r_ready) begin
        rsp.r_valid = 1'b0;
        if (rsp.r.last) begin
          reads_out--;
          pair_reads_out[rsp.r.id >> MgrTrkW]--;
        end
      end
      if (!rsp.r_valid) begin
        if (r_cur < 0) r_cur = pick_r();
        if (r_cur >= 0) begin
          longint unsigned addr;
          addr = beat_addr(ar_q[r_cur].ax, ar_q[r_cur].beat);
          rsp.r.id = ar_q[r_cur].ax.id;
          if (is_device(addr) && devices.regs_on) rsp.r.data = devices.register_read(addr);
          else if (is_device(addr))
            rsp.r.data = devices.answer(addr, ar_q[r_cur].generation, ar_q[r_cur].dev_data);
          else rsp.r.data = memory.beats.exists(addr >> 4) ? memory.beats[addr>>4] : '0;
          rsp.r.resp = RespOkay;
          if (slverr_beat(addr)) begin
            rsp.r.resp = mgr_error_resp;
            mgr_error_reads.push_back(cycle);
          end
          rsp.r.last  = (ar_q[r_cur].beat == ar_q[r_cur].ax.len);
          rsp.r_valid = 1'b1;
          if (rsp.r.last) begin
            ar_q.delete(r_cur);
            r_cur = -1;
          end else begin
            ar_q[r_cur].beat++;
          end
        end
      end

      // request backpressure
      rsp.aw_ready = !mgr_hold_writes && !mgr_hold_aw && !chance(bp_pct);
      rsp.w_ready  = !mgr_hold_writes && !mgr_hold_w && !chance(bp_pct);
      rsp.ar_ready = !mgr_hold_reads && !chance(bp_pct);
      rsp_q <= rsp;
    end
  end

  // manager channel rules
  property p_stable(valid, ready, payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_aw_stable :
  assert property (p_stable(mgr_req_i.aw_valid, mgr_rsp_o.aw_ready, mgr_req_i.aw))
  else fail("manager AW dropped or changed before ready");
  a_w_stable :
  assert property (p_stable(mgr_req_i.w_valid, mgr_rsp_o.w_ready, mgr_req_i.w))
  else fail("manager W dropped or changed before ready");
  a_ar_stable :
  assert property (p_stable(mgr_req_i.ar_valid, mgr_rsp_o.ar_ready, mgr_req_i.ar))
  else fail("manager AR dropped or changed before ready");
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        mgr_req_i.aw_valid,
        mgr_req_i.w_valid,
        mgr_req_i.ar_valid,
        mgr_req_i.b_ready,
        mgr_req_i.r_ready
      }
  ))
  else fail("manager control signal unknown");

endmodule
