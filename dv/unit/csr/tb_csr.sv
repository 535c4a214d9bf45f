`timescale 1ns / 1ps

module tb_csr;
  import eb_pkg::*;

  localparam int unsigned MaxCycles = 200000;
  localparam logic [31:0] LineMask = (32'd1 << LineCntW) - 1;

  // register kinds of the model
  localparam int KindRw = 0;
  localparam int KindRo = 1;
  localparam int KindStatus = 2;
  localparam int KindCommits = 3;
  localparam int KindRollbacks = 4;
  localparam int KindDrainedLo = 5;
  localparam int KindDrainedHi = 6;

  typedef struct {
    int          kind;
    int          pair;
    logic [31:0] reset;
    logic [31:0] wmask;
    logic [31:0] lmask;
  } reg_desc_t;

  logic                                      clk;
  logic                                      rst_n;
  apb_req_t                                  apb_req;
  apb_rsp_t                                  apb_rsp;
  pair_cfg_t   [NumPairs-1:0]                pair_cfg;
  logic        [NumPairs-1:0]                fence_clear;
  fw_table_t                                 fw;
  irq_route_t  [ NumIrqs-1:0]                irq_route;
  logic                                      locked;
  inj_cfg_t                                  inj;
  logic                                      inj_done;
  regwin_req_t                               ras_req;
  regwin_rsp_t                               ras_rsp;
  regwin_req_t                               ras_req_q;
  pair_stat_t  [NumPairs-1:0]                pair_stat;
  pair_stat_t  [NumPairs-1:0]                status;
  logic        [NumPairs-1:0]                ev_commit;
  logic        [NumPairs-1:0]                ev_rollback;
  logic        [NumPairs-1:0][DrainIncW-1:0] ev_drained;
  logic        [NumPairs-1:0]                pulse;

  // pair state from the status driver, events from the event driver
  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      pair_stat[p] = status[p];
      pair_stat[p].commit = ev_commit[p];
      pair_stat[p].rollback = ev_rollback[p];
      pair_stat[p].drained = ev_drained[p];
    end
  end

  eb_csr dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .apb_req_i    (apb_req),
      .apb_rsp_o    (apb_rsp),
      .pair_cfg_o   (pair_cfg),
      .fence_clear_o(fence_clear),
      .fw_o         (fw),
      .irq_route_o  (irq_route),
      .locked_o     (locked),
      .inj_o        (inj),
      .inj_done_i   (inj_done),
      .ras_req_o    (ras_req),
      .ras_rsp_i    (ras_rsp),
      .pair_stat_i  (pair_stat)
  );

  reg_desc_t              regs         [int];
  logic            [31:0] value        [int];
  bit                     lock;
  longint unsigned        commits      [NumPairs];
  longint unsigned        rollbacks    [NumPairs];
  longint unsigned        drained      [NumPairs];
  longint unsigned        snap;
  logic            [31:0] hi_latch     [NumPairs];
  int                     fence_seen   [NumPairs];
  int                     cycle;
  int                     errors;
  int                     seed;
  bit                     events_on;
  bit                     ras_open;

  assign ras_rsp.err   = !ras_open || ras_req_q.addr[2];
  assign ras_rsp.rdata = {22'h2a_5a5a, ras_req_q.addr};
  int                     ras_reqs;
  int                     transfers;
  int                     slverrs;
  int                     since_reset;
  int                     first_setups;

  function automatic int rnd(int n);
    return (n <= 1) ? 0 : int'($urandom % n);
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic int pair_base(int p);
    return 'h100 + 'h40 * p;
  endfunction

  function automatic void add_reg(int addr, int kind, int pair, logic [31:0] rst,
                                  logic [31:0] wmask, logic [31:0] lmask);
    regs[addr] = '{kind: kind, pair: pair, reset: rst, wmask: wmask, lmask: lmask};
  endfunction

  // the register map
  function automatic void build_map();
    add_reg('h000, KindRo, 0, 32'h4542_0100, '0, '0);
    add_reg('h004, KindRo, 0, 32'(NumPairs) | (32'(NumSets) << 4) | (32'(NumWays) << 16), '0, '0);
    add_reg('h008, KindRw, 0, '0, 32'h1, '0);
    for (int p = 0; p < NumPairs; p++) begin
      int b = pair_base(p);
      add_reg(b + 'h00, KindRw, p, 32'(p) << 4, 32'h0000_00f3, 32'h0000_00f0);
      add_reg(b + 'h04, KindRw, p, 32'd1024, 32'h00ff_ffff, '0);
      add_reg(b + 'h08, KindRw, p, 32'd1, 32'h0000_00ff, 32'h0000_00ff);
      add_reg(b + 'h0c, KindRw, p, 32'd8, 32'h0000_003f, 32'h0000_003f);
      add_reg(b + 'h10, KindRw, p, 32'(NumLines / (2 * NumPairs)), LineMask, LineMask);
      add_reg(b + 'h14, KindRw, p, '0, LineMask | 32'h0001_0000, LineMask | 32'h0001_0000);
      add_reg(b + 'h18, KindRw, p, 32'd24, 32'h0000_00ff, '0);
      add_reg(b + 'h1c, KindRw, p, 32'd4096, 32'h0000_ffff, '0);
      add_reg(b + 'h20, KindStatus, p, '0, '0, '0);
      add_reg(b + 'h24, KindCommits, p, '0, '0, '0);
      add_reg(b + 'h28, KindRollbacks, p, '0, '0, '0);
      add_reg(b + 'h2c, KindDrainedLo, p, '0, '0, '0);
      add_reg(b + 'h30, KindDrainedHi, p, '0, '0, '0);
    end
    for (int r = 0; r < NumRegions; r++) begin
      add_reg('h400 + 'h10 * r, KindRw, 0, '0, 32'h0fff_ffff, 32'h0fff_ffff);
      add_reg('h404 + 'h10 * r, KindRw, 0, '0, 32'h0fff_ffff, 32'h0fff_ffff);
      add_reg('h408 + 'h10 * r, KindRw, 0, '0, 32'h0000_ffff, 32'h0000_ffff);
      add_reg('h40c + 'h10 * r, KindRw, 0, '0, 32'h0000_0007, 32'h0000_0007);
    end
    for (int i = 0; i < NumIrqs; i++) add_reg('h800 + 4 * i, KindRw, 0, '0, 32'h0000_0301, '0);
    add_reg('ha00, KindRw, 0, '0, 32'h007f_33f1, '0);
  endfunction

  function automatic void model_reset();
    foreach (regs[a]) value[a] = regs[a].reset;
    lock = 0;
    for (int p = 0; p < NumPairs; p++) begin
      commits[p] = 0;
      rollbacks[p] = 0;
      drained[p] = 0;
      hi_latch[p] = 0;
      fence_seen[p] = 0;
    end
  endfunction

  function automatic logic [31:0] strb_mask(logic [3:0] strb);
    logic [31:0] m;
    for (int b = 0; b < 4; b++) m[8*b+:8] = {8{strb[b]}};
    return m;
  endfunction

  // value a read must return, counters taken at the setup cycle
  function automatic logic [31:0] expect_read(int addr);
    reg_desc_t d = regs[addr];
    pair_stat_t s;
    logic [31:0] v;
    case (d.kind)
      KindStatus: begin
        s = pair_stat[d.pair];
        v = '0;
        v[0] = s.enabled;
        v[1] = s.fenced;
        v[2] = s.halted;
        v[3] = s.restoring;
        v[7:4] = s.epoch;
        v[9:8] = s.retries;
        v[16+:LineCntW] = s.lines;
        return v;
      end
      KindCommits: return commits[d.pair][31:0];
      KindRollbacks: return rollbacks[d.pair][31:0];
      KindDrainedLo: return drained[d.pair][31:0];
      KindDrainedHi: return hi_latch[d.pair];
      default: return value[addr];
    endcase
  endfunction

  // the answer a write must get, and its effect on the model
  function automatic bit expect_write(int addr, logic [31:0] wdata, logic [3:0] strb,
                                      output logic [31:0] next);
    reg_desc_t d;
    logic [31:0] bytes;
    next = '0;
    if (!regs.exists(addr)) return 1'b1;
    d = regs[addr];
    if (d.kind != KindRw) return 1'b1;
    bytes = strb_mask(strb);
    next  = ((value[addr] & ~bytes) | (wdata & bytes)) & d.wmask;
    if (addr >= 'h800 && addr < 'h900 && 32'(next[9:8]) >= NumPairs) return 1'b1;
    if (addr == 'ha00 && 32'(next[9:8]) >= NumPairs) return 1'b1;
    if (lock && ((next ^ value[addr]) & d.lmask) != '0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void apply_write(int addr, logic [31:0] next);
    if (addr == 'h008) begin
      lock = lock || next[0];
      value[addr] = {31'b0, lock};
      return;
    end
    if (addr >= 'h100 && addr < 'h100 + 'h40 * NumPairs && (addr & 'h3f) == 0) begin
      if (next[1]) fence_seen[(addr-'h100)/'h40]--;
      next[1] = 1'b0;
    end
    value[addr] = next;
  endfunction

  // outputs against the model
  task automatic check_outputs();
    @(negedge clk);
    for (int p = 0; p < NumPairs; p++) begin
      int b = pair_base(p);
      if (pair_cfg[p].enable != value[b][0]) fail($sformatf("pair %0d enable output", p));
      if (pair_cfg[p].domain != value[b][7:4]) fail($sformatf("pair %0d domain output", p));
      if (pair_cfg[p].budget != value[b+'h04][BudgetW-1:0])
        fail($sformatf("pair %0d budget output", p));
      if (pair_cfg[p].weight != value[b+'h08][WeightW-1:0])
        fail($sformatf("pair %0d weight output", p));
      if (pair_cfg[p].rd_credits != value[b+'h0c][CreditW-1:0])
        fail($sformatf("pair %0d credits output", p));
      if (pair_cfg[p].line_limit != value[b+'h10][LineCntW-1:0])
        fail($sformatf("pair %0d line limit output", p));
      if (pair_cfg[p].borrow_limit != value[b+'h14][LineCntW-1:0])
        fail($sformatf("pair %0d borrow limit output", p));
      if (pair_cfg[p].borrow_en != value[b+'h14][16])
        fail($sformatf("pair %0d borrow enable output", p));
      if (pair_cfg[p].headroom != value[b+'h18][HeadroomW-1:0])
        fail($sformatf("pair %0d headroom output", p));
      if (pair_cfg[p].stall_timeout != value[b+'h1c][TimeoutW-1:0])
        fail($sformatf("pair %0d timeout output", p));
    end
    for (int r = 0; r < NumRegions; r++) begin
      int b = 'h400 + 'h10 * r;
      if (fw[r].base != value[b][27:0] || fw[r].limit != value[b+4][27:0] || fw[r].allow != value[b+8][15:0] ||
          fw[r].en != value[b+'hc][0] || fw[r].device != value[b+'hc][1] || fw[r].shared != value[b+'hc][2])
        fail($sformatf("firewall region %0d output", r));
    end
    for (int i = 0; i < NumIrqs; i++) begin
      if (irq_route[i].en != value['h800+4*i][0] || 32'(irq_route[i].pair) != 32'(value['h800+4*i][9:8]))
        fail($sformatf("interrupt %0d route output", i));
    end
    if (inj.arm != value['ha00][0] || inj.target != inj_target_e'(value['ha00][7:4]) ||
        32'(inj.pair) != 32'(value['ha00][9:8]) || inj.core != value['ha00][12] ||
        inj.double_bit != value['ha00][13] || inj.bit_pos != value['ha00][22:16])
      fail("injection output");
    if (locked != lock) fail("locked output");
  endtask

  // one apb transfer, the reply checked against the model
  task automatic xfer(int addr, bit write, logic [31:0] wdata, logic [3:0] strb,
                      output logic [31:0] rdata, output bit err, input bit back_to_back = 0);
    int waits = 0;
    bit ras = (addr >= 'hc00 && addr < 'h1000);
    @(negedge clk);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.paddr = 16'(addr);
    apb_req.pwrite = write;
    apb_req.pwdata = write ? wdata : 32'hdead_beef;
    apb_req.pstrb = write ? strb : 4'h0;
    apb_req.pprot = 3'(rnd(8));
    @(negedge clk);
    apb_req.penable = 1'b1;
    forever begin
      @(posedge clk);
      if (apb_rsp.pready) break;
      waits++;
      if (waits > 4) begin
        fail($sformatf("no pready for %h", addr));
        break;
      end
    end
    if (ras && waits != 2)
      fail($sformatf("ras window access %h took %0d wait states", addr, waits));
    if (!ras && waits != 1) fail($sformatf("access %h took %0d wait states", addr, waits));
    rdata = apb_rsp.prdata;
    err   = apb_rsp.pslverr;
    transfers++;
    if (err) slverrs++;
    if (!back_to_back) begin
      @(negedge clk);
      apb_req.psel = 1'b0;
      apb_req.penable = 1'b0;
    end
  endtask

  task automatic check_read(int addr);
    logic [31:0] rdata;
    logic [31:0] exp;
    bit err;
    bit mapped = regs.exists(addr);
    xfer(addr, 1'b0, '0, '0, rdata, err);
    if (!mapped) begin
      if (!err) fail($sformatf("read of unmapped %h without pslverr", addr));
      return;
    end
    if (err) fail($sformatf("read of %h got pslverr", addr));
    exp = expect_read(addr);
    if (regs[addr].kind == KindCommits || regs[addr].kind == KindRollbacks || regs[addr].kind == KindDrainedLo)
      exp = snap[31:0];
    if (rdata !== exp) fail($sformatf("read of %h: %h, expected %h", addr, rdata, exp));
  endtask

  task automatic check_write(int addr, logic [31:0] wdata, logic [3:0] strb);
    logic [31:0] rdata;
    logic [31:0] next;
    bit err;
    bit exp_err;
    exp_err = expect_write(addr, wdata, strb, next);
    xfer(addr, 1'b1, wdata, strb, rdata, err);
    if (err != exp_err)
      fail($sformatf(
           "write %h to %h strobes %b: pslverr %0d, expected %0d", wdata, addr, strb, err, exp_err
           ));
    if (!exp_err) apply_write(addr, next);
  endtask

  // counters and the snapshot of the first access cycle, in which the block reads a registered setup
  apb_req_t apb_prev;

  always @(posedge clk) begin
    cycle++;
    if (cycle > MaxCycles) begin
      fail("watchdog: cycle limit reached");
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    if (!rst_n) begin
      since_reset = 0;
      if (apb_rsp.pready) fail("pready high in reset");
      if (fence_clear != '0 || locked || ras_req.valid)
        fail("an output is not at its reset value in reset");
    end else begin
      if (since_reset == 0 && apb_req.psel && !apb_req.penable) first_setups++;
      since_reset++;
      if (apb_prev.psel && !apb_prev.penable && !apb_prev.pwrite && regs.exists(
              int'(apb_prev.paddr)
          )) begin
        reg_desc_t d;
        d = regs[int'(apb_prev.paddr)];
        case (d.kind)
          KindCommits: snap = commits[d.pair];
          KindRollbacks: snap = rollbacks[d.pair];
          KindDrainedLo: begin
            snap = drained[d.pair];
            hi_latch[d.pair] = drained[d.pair][63:32];
          end
          default: snap = 0;
        endcase
      end
      for (int p = 0; p < NumPairs; p++) begin
        commits[p]   = (commits[p] + longint'(pair_stat[p].commit)) & 64'hffff_ffff;
        rollbacks[p] = (rollbacks[p] + longint'(pair_stat[p].rollback)) & 64'hffff_ffff;
        drained[p] += longint'(pair_stat[p].drained);
        if (fence_clear[p]) fence_seen[p]++;
      end
      if (ras_req.valid) begin
        ras_reqs++;
        if (!(apb_prev.psel && !apb_prev.penable && apb_req.psel && apb_req.penable))
          fail("ras request outside the first access cycle");
        if (ras_req.addr != apb_req.paddr[RegWinW-1:0] || ras_req.write != apb_req.pwrite ||
            (apb_req.pwrite && (ras_req.wdata != apb_req.pwdata || ras_req.strb != apb_req.pstrb)))
          fail("ras request fields");
      end
    end
    // ras model: registers the request and answers in the cycle it acts, errs unless the window
    // is open
    ras_req_q     <= ras_req;
    apb_prev      = rst_n ? apb_req : '0;
    if (events_on) begin
      for (int p = 0; p < NumPairs; p++) begin
        ev_commit[p]   <= ($urandom % 4) == 0;
        ev_rollback[p] <= ($urandom % 9) == 0;
        ev_drained[p]  <= DrainIncW'($urandom % (StrbW + 1));
      end
    end else begin
      for (int p = 0; p < NumPairs; p++) begin
        ev_commit[p]   <= 1'b0;
        ev_rollback[p] <= 1'b0;
        ev_drained[p]  <= pulse[p] ? DrainIncW'(StrbW) : '0;
        pulse[p] = 1'b0;
      end
    end
  end

  task automatic all_reads();
    foreach (regs[a]) check_read(a);
  endtask

  task automatic idle(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    model_reset();
    apb_req = '0;
    // released just after an edge so that the next setup phase is the first cycle after reset
    #0.5 rst_n = 1'b1;
  endtask

  function automatic int random_unmapped();
    int a;
    do begin
      case (rnd(
          6
      ))
        0: a = rnd('h100) & ~3;
        1: a = 'h100 + (rnd('h100) & ~3);
        2: a = 'h400 + (rnd('h400) & ~3);
        3: a = 'h900 + (rnd('h300) & ~3);
        4: a = 'h1000 + (rnd('hf000) & ~3);
        default: a = rnd('h1000) | (1 + rnd(3));
      endcase
    end while (regs.exists(
        a
    ) || (a >= 'hc00 && a < 'h1000));
    return a;
  endfunction

  function automatic int random_rw();
    int keys[$];
    foreach (regs[a]) if (regs[a].kind == KindRw) keys.push_back(a);
    return keys[rnd(keys.size())];
  endfunction

  function automatic logic [31:0] random_value(int addr);
    logic [31:0] v = $urandom;
    // mostly legal pair and target values so that writes land
    if (addr >= 'h800 && addr < 'h900 && rnd(4) != 0) v[9:8] = 2'(rnd(NumPairs));
    if (addr == 'ha00 && rnd(4) != 0) begin
      v[9:8] = 2'(rnd(NumPairs));
      v[6:4] = 3'(rnd(8));
    end
    return v;
  endfunction

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    logic [31:0] rdata;
    logic [31:0] next;
    bit err;
    int addr;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_csr: seed %0d, %0d pairs", seed, NumPairs);
    errors = 0;
    cycle = 0;
    events_on = 0;
    ras_open = 0;
    ras_reqs = 0;
    transfers = 0;
    slverrs = 0;
    since_reset = 0;
    first_setups = 0;
    apb_req = '0;
    inj_done = 1'b0;
    ras_req_q = '0;
    status = '0;
    ev_commit = '0;
    ev_rollback = '0;
    ev_drained = '0;
    pulse = '0;
    build_map();
    model_reset();
    rst_n = 1'b0;
    idle(3);
    #0.5 rst_n = 1'b1;

    // an access in the first cycle after reset
    check_read('h000);
    check_outputs();

    // reset values of every register
    all_reads();
    check_outputs();
    $display("reset values: %0d registers read", regs.num());

    // unmapped addresses, reads and writes
    for (int n = 0; n < 300; n++) begin
      addr = random_unmapped();
      if (rnd(2) == 0) check_read(addr);
      else begin
        xfer(addr, 1'b1, $urandom, 4'(rnd(16)), rdata, err);
        if (!err) fail($sformatf("write of unmapped %h without pslverr", addr));
      end
    end
    all_reads();

    // read-only registers refuse writes
    foreach (regs[a]) begin
      if (regs[a].kind != KindRw) begin
        check_write(a, $urandom, 4'hf);
      end
    end
    all_reads();

    // random writes with byte strobes, read back
    for (int n = 0; n < 3000; n++) begin
      addr = random_rw();
      if (addr == 'h008) continue;
      check_write(addr, random_value(addr), 4'(rnd(16)));
      if (rnd(3) == 0) check_read(addr);
      if (n % 100 == 0) check_outputs();
    end
    all_reads();
    check_outputs();

    // fence clear is a one-cycle pulse and reads as zero
    for (int p = 0; p < NumPairs; p++) begin
      check_write(pair_base(p), value[pair_base(p)] | 32'h2, 4'h1);
      idle(3);
      if (fence_seen[p] != 0)
        fail($sformatf(
             "pair %0d fence clear pulsed %0d times against one write", p, fence_seen[p] + 1));
      check_read(pair_base(p));
    end

    // injection arm clears when the injection has happened
    check_write('ha00, 32'h0005_1121, 4'hf);
    idle(2);
    check_outputs();
    @(negedge clk);
    inj_done = 1'b1;
    @(negedge clk);
    inj_done = 1'b0;
    value['ha00][0] = 1'b0;
    idle(1);
    check_read('ha00);
    check_outputs();
    check_write('ha00, 32'h0000_0071, 4'hf);
    if (NumPairs < 4) check_write('ha00, 32'h0000_0321, 4'hf);

    // counters under events, with the high word latched at the low read
    events_on = 1;
    for (int n = 0; n < 400; n++) begin
      int p;
      int b;
      p = rnd(NumPairs);
      b = pair_base(p);
      check_read(b + 'h24 + 4 * rnd(3));
      if (rnd(3) == 0) check_read(b + 'h30);
      if (rnd(2) == 0) idle(rnd(8));
    end
    events_on = 0;
    idle(2);
    all_reads();

    // counter wrap and the carry into the high word, preset through the hierarchy
    @(negedge clk);
    force dut.u_stat.commits_q = {NumPairs{32'hffff_fffe}};
    force dut.u_stat.rollbacks_q = {NumPairs{32'hffff_ffff}};
    force dut.u_stat.drained_lo_q = {NumPairs{32'hffff_ff00}};
    force dut.u_stat.drained_hi_q = {NumPairs{32'h0000_0007}};
    release dut.u_stat.commits_q;
    release dut.u_stat.rollbacks_q;
    release dut.u_stat.drained_lo_q;
    release dut.u_stat.drained_hi_q;
    for (int p = 0; p < NumPairs; p++) begin
      commits[p]   = 64'hffff_fffe;
      rollbacks[p] = 64'hffff_ffff;
      drained[p]   = 64'h0000_0007_ffff_ff00;
    end
    events_on = 1;
    for (int n = 0; n < 200; n++) begin
      int p;
      int b;
      p = rnd(NumPairs);
      b = pair_base(p);
      check_read(b + 'h2c);
      check_read(b + 'h30);
      check_read(b + 'h24 + 4 * rnd(2));
    end
    events_on = 0;
    idle(2);
    for (int p = 0; p < NumPairs; p++) begin
      if (drained[p][63:32] == 64'h7) fail($sformatf("pair %0d drained count never carried", p));
      if (commits[p] > 64'h1000_0000 || rollbacks[p] > 64'h1000_0000) fail("counters did not wrap");
    end
    all_reads();

    // a low read in the cycle that carries into the high word
    for (int p = 0; p < NumPairs; p++) begin
      @(negedge clk);
      force dut.u_stat.drained_lo_q = {NumPairs{32'hffff_fff8}};
      force dut.u_stat.drained_hi_q = {NumPairs{32'h0000_0005}};
      release dut.u_stat.drained_lo_q;
      release dut.u_stat.drained_hi_q;
      for (int q = 0; q < NumPairs; q++) drained[q] = 64'h0000_0005_ffff_fff8;
      @(negedge clk);
      pulse[p] = 1'b1;
      @(posedge clk);
      @(posedge clk);
      check_read(pair_base(p) + 'h2c);
      check_read(pair_base(p) + 'h30);
      if (hi_latch[p] != 32'h6) fail("carry read not exercised");
    end

    // status follows the pair state
    for (int n = 0; n < 50; n++) begin
      @(negedge clk);
      for (int p = 0; p < NumPairs; p++) begin
        status[p].enabled = 1'($urandom);
        status[p].fenced = 1'($urandom);
        status[p].halted = 1'($urandom);
        status[p].restoring = 1'($urandom);
        status[p].epoch = epoch_t'($urandom);
        status[p].retries = 2'($urandom);
        status[p].lines = line_cnt_t'($urandom % (NumLines + 1));
      end
      check_read(pair_base(rnd(NumPairs)) + 'h20);
    end

    // ras window: refused while eb_ras is absent, answered once it is there
    for (int n = 0; n < 20; n++) begin
      addr = 'hc00 + (rnd('h400) & ~3);
      xfer(addr, rnd(2) == 1, $urandom, 4'hf, rdata, err);
      if (!err) fail($sformatf("ras window %h answered without pslverr while closed", addr));
    end
    ras_open = 1;
    for (int n = 0; n < 40; n++) begin
      addr = 'hc00 + (rnd('h400) & ~3);
      xfer(addr, rnd(2) == 1, $urandom, 4'hf, rdata, err);
      if (err != addr[2]) fail($sformatf("ras window %h pslverr %0d", addr, err));
      if (!apb_req.pwrite && !err && rdata != {22'h2a_5a5a, 10'(addr)})
        fail($sformatf("ras window %h data", addr));
    end
    if (ras_reqs != 60) fail($sformatf("%0d ras requests for 60 accesses", ras_reqs));
    all_reads();

    // lock: locked fields refuse changes, the rest stays writable
    check_write('h008, 32'h1, 4'hf);
    idle(1);
    check_outputs();
    for (int n = 0; n < 3000; n++) begin
      addr = random_rw();
      if (rnd(3) == 0) check_write(addr, value[addr], 4'hf);
      else check_write(addr, random_value(addr), 4'(rnd(16)));
      if (n % 100 == 0) check_outputs();
    end
    for (int p = 0; p < NumPairs; p++) begin
      check_write(pair_base(p), value[pair_base(p)] ^ 32'h1, 4'h1);
      check_write(pair_base(p), value[pair_base(p)] ^ 32'h11, 4'h1);
      check_write(pair_base(p) + 'h08, value[pair_base(p)+'h08] + 1, 4'hf);
    end
    check_write('h400, 32'h1234, 4'hf);
    check_write('h008, 32'h0, 4'hf);
    all_reads();
    check_outputs();
    if (!locked) fail("lock cleared by a write");

    // back-to-back transfers without idle cycles
    for (int n = 0; n < 50; n++) begin
      logic [31:0] v;
      v = '0;
      addr = pair_base(rnd(NumPairs)) + 'h04;
      v = $urandom;
      xfer(addr, 1'b1, v, 4'hf, rdata, err, 1);
      value[addr] = v & 32'h00ff_ffff;
      xfer(addr, 1'b0, '0, '0, rdata, err, 1);
      if (rdata != value[addr]) fail("back-to-back read");
    end
    @(negedge clk);
    apb_req = '0;
    idle(1);

    // reset in the middle of a transfer, then an access in the first cycle after it
    @(negedge clk);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.paddr = 16'h0104;
    apb_req.pwrite = 1'b1;
    apb_req.pwdata = 32'h55;
    apb_req.pstrb = 4'hf;
    @(negedge clk);
    apb_req.penable = 1'b1;
    do_reset(3);
    check_write(pair_base(0) + 'h18, 32'h77, 4'hf);
    all_reads();
    check_outputs();

    if (first_setups != 2) fail("an access in the first cycle after reset did not happen");
    if (slverrs == 0 || transfers < 1000) fail("too few transfers or no pslverr seen");
    $display("%0d transfers, %0d with pslverr", transfers, slverrs);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

endmodule
