// port rules of every core, checked in every top-level run
localparam int unsigned PortFaultsShown = 8;
localparam int unsigned PortReleaseEdges = 3;
localparam int unsigned PortArrivalMargin = 3;
localparam int unsigned PortReadBeats = 64;

typedef struct {
  longint unsigned at;
  longint unsigned addr;
  bit              held_class;
  bit              device;
} port_aw_t;

port_aw_t        port_aws          [NumCores] [$];
bit              port_in_burst     [NumCores];
bit              port_prev_valid   [NumCores];
longint unsigned port_prev_addr    [NumCores];
bit              port_open         [NumCores];
longint unsigned port_arrival      [NumCores];
longint unsigned port_r_owed       [NumCores];
longint unsigned port_w_done       [NumCores];
longint unsigned port_b_seen       [NumCores];
bit              port_dev_epoch    [NumCores];
count_t          port_retired_q    [NumCores];
count_t          port_retired_qq   [NumCores];
count_t          port_limit_q      [NumCores];
bit              port_store_valid  [NumCores];
longint unsigned port_store_line   [NumCores];
int unsigned     port_edges;
bit              port_reset_seen;
int unsigned     port_faults;
longint unsigned port_same_cycle   [NumCores];
longint unsigned port_known_checks;
longint unsigned port_dev_writes;

initial begin
  port_edges = 0;
  port_reset_seen = 0;
  port_faults = 0;
  port_known_checks = 0;
  port_dev_writes = 0;
  for (int c = 0; c < NumCores; c++) port_same_cycle[c] = 0;
end

function automatic void port_fail(string why);
  port_faults++;
  if (port_faults <= PortFaultsShown) fail(why);
endfunction

// a write whose first beat may not share the cycle of its AW: a device write or an atomic
function automatic bit port_held_class(core_aw_t aw);
  return aw.user != '0 || aw.lock || (dev_regions && is_device(longint'(aw.addr)));
endfunction

// a write that the region table may refuse, whose class the testbench cannot name
function automatic bit port_unclassified(longint unsigned addr);
  return is_denied(addr) || (pair_of(addr) < 0 && !is_io_addr(addr));
endfunction

function automatic bit port_same_line(int c, longint unsigned addr);
  longint unsigned line;
  line = addr >> LineOffW;
  return (port_prev_valid[c] && line == port_prev_addr[c] >> LineOffW) ||
      (port_store_valid[c] && line == port_store_line[c]);
endfunction

function automatic void port_clear(int c);
  port_aws[c].delete();
  port_in_burst[c] = 0;
  port_prev_valid[c] = 0;
  port_open[c] = 0;
  port_store_valid[c] = 0;
  port_r_owed[c] = 0;
  port_w_done[c] = 0;
  port_b_seen[c] = 0;
  port_dev_epoch[c] = 0;
endfunction

function automatic void port_first_beat(int c);
  port_aw_t aw;
  if (port_aws[c].size() == 0) begin
    // Acceptance: the first beat of a write is accepted in the cycle of its AW at the earliest
    if (!ctrl_out[c].halt) port_fail($sformatf("core %0d first W beat accepted before its AW", c));
    return;
  end
  aw = port_aws[c].pop_front();

  // Acceptance: the rules below are the main core's, and a halted pair drops what it accepts
  if (c % 2 == 1 || ctrl_out[c].halt) return;

  // Acceptance: the first cacheable store after a device write of the epoch opens the next epoch
  if (!aw.held_class && !port_unclassified(aw.addr) && port_dev_epoch[c])
    port_fail($sformatf("core %0d store to 0x%0h taken in the epoch of a device write", c, aw.addr
              ));
  if (aw.device) begin
    port_dev_epoch[c] = 1;
    port_dev_writes++;
  end
  if (aw.at != cycle) return;
  port_same_cycle[c]++;
  if (aw.held_class) begin
    // Acceptance: a device write's or atomic's first beat comes a cycle after its AW at the earliest
    port_fail(
        $sformatf(
        "core %0d device write or atomic at 0x%0h: first beat in the cycle of its AW", c, aw.addr));
  end else if (!port_unclassified(aw.addr) && !port_same_line(c, aw.addr)) begin
    // Port timing: in its AW's cycle a cacheable first beat is taken only by the gather-line
    // compare, so its line is that of the core's previous store or AW
    port_fail($sformatf(
              "core %0d write at 0x%0h: first beat in the cycle of its AW, previous AW %s",
              c,
              aw.addr,
              port_prev_valid[c] ? $sformatf(
                  "at 0x%0h in another line", port_prev_addr[c]
              ) : "none since reset"
              ));
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    port_reset_seen = 1;
    port_edges = 0;
  end else if (port_edges <= PortReleaseEdges + 1) begin
    port_edges++;
  end

  for (int c = 0; c < NumCores; c++) begin
    bit aw_hs, w_hs, held, arrived;
    aw_hs = core_req[c].aw_valid && core_rsp[c].aw_ready;
    w_hs  = core_req[c].w_valid && core_rsp[c].w_ready;
    held  = !rst_n || port_edges <= PortReleaseEdges;

    // Reset: nothing is accepted until the synchronized release at the third edge after rst_ni rises
    if (held && (aw_hs || w_hs || (core_req[c].ar_valid && core_rsp[c].ar_ready) ||
                 (ctrl_in[c].ckpt_valid && ctrl_out[c].ckpt_ready)))
      port_fail($sformatf("core %0d transfer accepted before the release of reset", c));

    // Reset: the first cycle after the release accepts on every port
    if (rst_n && port_edges == PortReleaseEdges + 1 &&
        (!ctrl_out[c].ckpt_ready || (c % 2 == 0 && !core_rsp[c].ar_ready)))
      port_fail($sformatf(
                "core %0d not ready in the first cycle after the release (ar %b ckpt %b)",
                c,
                core_rsp[c].ar_ready,
                ctrl_out[c].ckpt_ready
                ));

    if (held || core_reset[c]) begin
      port_clear(c);
    end else begin
      if (ctrl_in[c].marker || ctrl_out[c].halt) port_dev_epoch[c] = 0;

      // Port timing: the permission register of a write taken in its arrival cycle was formed
      // from the registered count, which must be 3 below the limit
      if (!port_open[c] && (core_req[c].aw_valid || core_req[c].w_valid)) begin
        port_open[c] = 1;
        port_arrival[c] = cycle;
      end
      arrived = port_open[c] && port_arrival[c] == cycle;
      if (c % 2 == 0 && arrived && w_hs && !port_in_burst[c] && !ctrl_out[c].halt &&
          !ctrl_out[c].restart &&
          port_retired_qq[c] + PortArrivalMargin > (port_limit_q[c] > ctrl_out[c].limit ?
                                                    port_limit_q[c] : ctrl_out[c].limit))
        port_fail($sformatf(
                  "core %0d write taken in its arrival cycle with count %0d two cycles before and limit %0d",
                  c,
                  port_retired_qq[c],
                  port_limit_q[c]
                  ));

      if (aw_hs) begin
        port_aw_t aw;
        aw.at = cycle;
        aw.addr = longint'(core_req[c].aw.addr);
        aw.held_class = port_held_class(core_req[c].aw);
        aw.device = dev_regions && is_device(aw.addr) && core_req[c].aw.user == '0 &&
            !core_req[c].aw.lock;
        port_aws[c].push_back(aw);
      end
      if (w_hs) begin
        if (!port_in_burst[c]) port_first_beat(c);
        port_in_burst[c] = !core_req[c].w.last;
        if (core_req[c].w.last) begin
          port_open[c] = 0;
          port_w_done[c]++;
        end
      end

      // Bursts and response codes: every beat of a write is accepted before its B
      if (core_rsp[c].b_valid && core_req[c].b_ready) begin
        port_b_seen[c]++;
        if (port_b_seen[c] > port_w_done[c])
          port_fail($sformatf(
                    "core %0d B number %0d before the last beat of its write", c, port_b_seen[c]));
      end

      // Acceptance: a main-core read is taken only while its R beats owed, its own included,
      // stay at or below 64. Beats owed at a fence_clear are dropped, and an atomic's R beat has
      // no AR, so the count saturates at zero and can only miss a fault.
      if (core_req[c].ar_valid && core_rsp[c].ar_ready) begin
        if (c % 2 == 0 && !ctrl_out[c].halt &&
            port_r_owed[c] + core_req[c].ar.len + 1 > PortReadBeats)
          port_fail($sformatf(
                    "core %0d read of %0d beats taken with %0d R beats owed",
                    c,
                    core_req[c].ar.len + 1,
                    port_r_owed[c]
                    ));
        port_r_owed[c] += core_req[c].ar.len + 1;
      end
      if (core_rsp[c].r_valid && core_req[c].r_ready && port_r_owed[c] > 0) port_r_owed[c]--;
      if (aw_hs) begin
        port_prev_valid[c] = 1;
        port_prev_addr[c]  = longint'(core_req[c].aw.addr);
        if (!port_held_class(core_req[c].aw) && !port_unclassified(port_prev_addr[c])) begin
          port_store_valid[c] = 1;
          port_store_line[c]  = port_prev_addr[c] >> LineOffW;
        end
      end
    end
    port_retired_qq[c] = port_retired_q[c];
    port_retired_q[c] = ctrl_in[c].retired;
    port_limit_q[c] = ctrl_out[c].limit;
  end

  // Port timing, Reset: every handshake output is known from the first reset on
  if (port_reset_seen) begin
    port_known_checks++;
    for (int c = 0; c < NumCores; c++) begin
      if ($isunknown(
              {
                core_rsp[c].aw_ready,
                core_rsp[c].w_ready,
                core_rsp[c].b_valid,
                core_rsp[c].ar_ready,
                core_rsp[c].r_valid
              }
          ))
        port_fail($sformatf(
                  "core %0d ready or valid unknown (aw %b w %b b %b ar %b r %b)",
                  c,
                  core_rsp[c].aw_ready,
                  core_rsp[c].w_ready,
                  core_rsp[c].b_valid,
                  core_rsp[c].ar_ready,
                  core_rsp[c].r_valid
                  ));
      if ($isunknown(
              {
                ctrl_out[c].ckpt_ready,
                ctrl_out[c].restore_valid,
                ctrl_out[c].halt,
                ctrl_out[c].restart,
                ctrl_out[c].irq_valid,
                ctrl_out[c].close_req
              }
          ))
        port_fail($sformatf("control port %0d ready or valid unknown", c));
    end
    if ($isunknown(
            {
              mgr_req.aw_valid,
              mgr_req.w_valid,
              mgr_req.b_ready,
              mgr_req.ar_valid,
              mgr_req.r_ready,
              apb_rsp.pready,
              nmi,
              fault_n
            }
        ))
      port_fail("manager, APB, NMI or fault_n handshake unknown");
  end
end

// Port timing, probed between clock edges: the inputs are replaced for a moment while no
// register can change, and every output must stay as it was, except a main core's W ready when
// that core's AW valid, line address, AWATOP or lock change
typedef struct packed {
  core_rsp_t [NumCores-1:0] core;
  ctrl_out_t [NumCores-1:0] ctrl;
  mgr_req_t                 mgr;
  apb_rsp_t                 apb;
  logic [NumPairs-1:0]      nmi;
  logic                     fault_n;
} port_outputs_t;

int unsigned     port_probe_every;
longint unsigned port_probes;
longint unsigned port_probe_compares;
longint unsigned port_probe_atomics;
longint unsigned port_probe_state;
int unsigned     port_probe_faults;
int unsigned     port_probe_wready   [2];

function automatic void port_probe_fail(string why);
  port_probe_faults++;
  if (port_probe_faults <= PortFaultsShown) fail(why);
endfunction

initial begin
  port_probe_state = 64'h9e37_79b9_7f4a_7c15;
  port_probes = 0;
  port_probe_compares = 0;
  port_probe_atomics = 0;
  port_probe_faults = 0;
  port_probe_wready = '{0, 0};
  if (!$value$plusargs("port_probe_every=%d", port_probe_every)) port_probe_every = 16;
  if ($value$plusargs("seed=%d", port_probe_state)) port_probe_state ^= 64'h5851_f42d_4c95_7f2d;
end

// a generator of its own, so the probe leaves the random sequence of every test as it was
function automatic int unsigned port_random();
  port_probe_state ^= port_probe_state << 13;
  port_probe_state ^= port_probe_state >> 7;
  port_probe_state ^= port_probe_state << 17;
  return port_probe_state[31:0];
endfunction

function automatic port_outputs_t port_outputs();
  port_outputs_t now;
  now.core = core_rsp;
  now.ctrl = ctrl_out;
  now.mgr = mgr_req;
  now.apb = apb_rsp;
  now.nmi = nmi;
  now.fault_n = fault_n;
  return now;
endfunction

function automatic void port_random_bits(ref logic [1023:0] value, input int unsigned width);
  for (int k = 0; k < width; k += 32) value[k+:32] = port_random();
endfunction

// every input at random but each main core's AW valid, line address, AWATOP and lock
function automatic void port_probe_scramble();
  logic [1023:0] bits;
  for (int c = 0; c < NumCores; c++) begin
    core_aw_t kept;
    port_random_bits(bits, $bits(core_req_t));
    kept = core_req[c].aw;
    probe_core_req[c] = bits[$bits(core_req_t)-1:0];
    if (c % 2 == 0) begin
      probe_core_req[c].aw_valid = core_req[c].aw_valid;
      probe_core_req[c].aw.addr[AddrW-1:LineOffW] = kept.addr[AddrW-1:LineOffW];
      probe_core_req[c].aw.user = kept.user;
      probe_core_req[c].aw.lock = kept.lock;
    end
    port_random_bits(bits, $bits(ctrl_in_t));
    probe_ctrl_in[c] = bits[$bits(ctrl_in_t)-1:0];
  end
  port_random_bits(bits, $bits(mgr_rsp_t));
  probe_mgr_rsp = bits[$bits(mgr_rsp_t)-1:0];
  port_random_bits(bits, $bits(apb_req_t));
  probe_apb_req = bits[$bits(apb_req_t)-1:0];
  port_random_bits(bits, NumIrqs);
  probe_irq = bits[NumIrqs-1:0];
endfunction

function automatic void port_probe_inputs();
  probe_core_req = core_req;
  probe_ctrl_in = ctrl_in;
  probe_mgr_rsp = mgr_rsp;
  probe_apb_req = apb_req;
  probe_irq = irq;
endfunction

function automatic void port_probe_compare(port_outputs_t settled, int free_core, string what);
  port_outputs_t now;
  now = port_outputs();
  if (free_core >= 0) now.core[free_core].w_ready = settled.core[free_core].w_ready;
  if (now === settled) return;
  for (int c = 0; c < NumCores; c++) begin
    if (now.core[c] !== settled.core[c]) begin
      string fields;
      fields = "";
      if (now.core[c].aw_ready !== settled.core[c].aw_ready) fields = {fields, " AW ready"};
      if (now.core[c].w_ready !== settled.core[c].w_ready) fields = {fields, " W ready"};
      if ({now.core[c].b_valid, now.core[c].b} !== {settled.core[c].b_valid, settled.core[c].b})
        fields = {fields, " B"};
      if (now.core[c].ar_ready !== settled.core[c].ar_ready) fields = {fields, " AR ready"};
      if ({now.core[c].r_valid, now.core[c].r} !== {settled.core[c].r_valid, settled.core[c].r})
        fields = {fields, " R"};
      port_probe_fail($sformatf("core %0d%s changed within the cycle when %s", c, fields, what));
      if (fields == " W ready") port_probe_wready[c%2]++;
    end
    if (now.ctrl[c] !== settled.ctrl[c])
      port_probe_fail($sformatf("control port %0d output changed within the cycle when %s", c, what
                      ));
  end
  if (now.mgr !== settled.mgr || now.apb !== settled.apb || now.nmi !== settled.nmi ||
      now.fault_n !== settled.fault_n)
    port_probe_fail($sformatf(
                    "manager, APB, NMI or fault_n output changed within the cycle when %s", what));
endfunction

// W ready of main core m for an AW at the given address, one time step after it is applied
task automatic port_probe_aw(int unsigned m, longint unsigned addr, logic [AtopW-1:0] user,
                             bit lock, output logic ready);
  port_probe_inputs();
  probe_core_req[m].aw_valid = 1;
  probe_core_req[m].aw.addr = addr_t'(addr);
  probe_core_req[m].aw.user = user;
  probe_core_req[m].aw.lock = lock;
  probe_core_req[m].aw.len = 8'd0;
  probe_core_req[m].aw.size = 3'd3;
  probe_core_req[m].aw.burst = BurstIncr;
  probe_on = 1;
  #1;
  ready = core_rsp[m].w_ready;
endtask

// a main core with nothing presented or in flight, whose last store names the gather line
function automatic bit port_probe_idle(int unsigned m);
  return !core_req[m].aw_valid && !core_req[m].w_valid && port_aws[m].size() == 0 &&
      !port_in_burst[m] && port_store_valid[m] && !ctrl_out[m].halt;
endfunction

// Three input sets at most fit between the falling edge and the next rising edge, one time step
// each, so the probe alternates between two sequences from cycle to cycle.
task automatic port_probe();
  port_outputs_t settled;
  int unsigned m;
  longint unsigned addr;
  logic [1023:0] bits;
  logic other, atomic, exclusive, store;
  settled = port_outputs();
  m = 2 * (port_random() % NumPairs);
  addr = (port_store_line[m] << LineOffW) | (longint'(port_random() % 8) << 3);
  port_probes++;

  if (port_probes % 2 == 0) begin
    port_probe_scramble();
    probe_on = 1;
    #1;
    port_probe_compare(settled, -1,
                       "every input but the main cores' AW valid, line, AWATOP and lock changed");

    port_probe_inputs();
    port_random_bits(bits, $bits(core_aw_t));
    probe_core_req[m].aw = bits[$bits(core_aw_t)-1:0];
    probe_core_req[m].aw_valid = port_random() % 2;
    #1;
    port_probe_compare(settled, int'(m), $sformatf("the AW of core %0d changed", m));

    if (port_probe_idle(m)) begin
      port_probe_aw(m, addr, '0, 0, store);
      if (store) port_probe_compares++;
    end

    // SR-6: an atomic or exclusive AW to the gather line gets the W ready of a store to another
    // line, which is the second register's term alone
  end else if (port_probe_idle(m)) begin
    port_probe_aw(m, addr ^ (64'h1 << 12), '0, 0, other);
    port_probe_aw(m, addr, AtopW'(1 + port_random() % 63), port_random() % 2, atomic);
    port_probe_aw(m, addr, '0, 1, exclusive);
    port_probe_atomics++;
    if (atomic !== other || exclusive !== other)
      port_probe_fail($sformatf(
                      "core %0d W ready %b for a store to another line, %b for an atomic and %b for an exclusive AW to the gather line 0x%0h",
                      m,
                      other,
                      atomic,
                      exclusive,
                      addr
                      ));
  end
  probe_on = 0;
  if (clk !== 1'b0) port_probe_fail("the port probe ran into the rising edge");
endtask

initial begin
  wait (dispatched);
  if (port_probe_every != 0)
    forever begin
      @(negedge clk);
      if (!rst_n || port_edges <= PortReleaseEdges || cycle % port_probe_every != 0) continue;
      #1;
      port_probe();
    end
end

final begin
  longint unsigned same;
  same = 0;
  for (int c = 0; c < NumCores; c++) same += port_same_cycle[c];
  $display(
      "port rules: %0d first beats in the cycle of their AW, %0d device writes, %0d cycles checked for unknown handshakes, %0d faults",
      same, port_dev_writes, port_known_checks, port_faults);
  $display(
      "port probe: %0d cycles probed, %0d with a store to the gather line given W ready, %0d with an atomic and an exclusive AW, %0d faults",
      port_probes, port_probe_compares, port_probe_atomics, port_probe_faults);
  if (port_probe_faults != 0)
    $display(
        "port probe faults of W ready alone: %0d on main cores, %0d on checkers",
        port_probe_wready[0],
        port_probe_wready[1]
    );
  if (port_known_checks == 0) $error("port rules: no cycle was checked");
end
