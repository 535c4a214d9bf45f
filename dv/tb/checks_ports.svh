// port rules of every core, checked in every top-level run
localparam int unsigned PortFaultsShown = 8;
localparam int unsigned PortReleaseEdges = 3;
localparam int unsigned PortArrivalMargin = 3;
localparam int unsigned PortPageOffW = 12;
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
count_t          port_limit_q      [NumCores];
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

function automatic void port_clear(int c);
  port_aws[c].delete();
  port_in_burst[c] = 0;
  port_prev_valid[c] = 0;
  port_open[c] = 0;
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
  end else if (!port_unclassified(
          aw.addr
      ) && !(port_prev_valid[c] &&
             (aw.addr >> PortPageOffW) == (port_prev_addr[c] >> PortPageOffW))) begin
    // Acceptance: a cacheable first beat shares its AW's cycle only in the page of the previous AW
    port_fail($sformatf(
              "core %0d write at 0x%0h: first beat in the cycle of its AW, previous AW %s",
              c,
              aw.addr,
              port_prev_valid[c] ? $sformatf(
                  "at 0x%0h in another 4 KB page", port_prev_addr[c]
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

      // Acceptance: a main-core write taken in its arrival cycle needs a count 3 below the limit
      if (!port_open[c] && (core_req[c].aw_valid || core_req[c].w_valid)) begin
        port_open[c] = 1;
        port_arrival[c] = cycle;
      end
      arrived = port_open[c] && port_arrival[c] == cycle;
      if (c % 2 == 0 && arrived && w_hs && !port_in_burst[c] && !ctrl_out[c].halt &&
          !ctrl_out[c].restart &&
          port_retired_q[c] + PortArrivalMargin > (port_limit_q[c] > ctrl_out[c].limit ?
                                                   port_limit_q[c] : ctrl_out[c].limit))
        port_fail($sformatf(
                  "core %0d write taken in its arrival cycle with count %0d and limit %0d in the cycle before",
                  c,
                  port_retired_q[c],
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
      end
    end
    port_retired_q[c] = ctrl_in[c].retired;
    port_limit_q[c]   = ctrl_out[c].limit;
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

final begin
  longint unsigned same;
  same = 0;
  for (int c = 0; c < NumCores; c++) same += port_same_cycle[c];
  $display(
      "port rules: %0d first beats in the cycle of their AW, %0d device writes, %0d cycles checked for unknown handshakes, %0d faults",
      same, port_dev_writes, port_known_checks, port_faults);
  if (port_known_checks == 0) $error("port rules: no cycle was checked");
end
