  // ras register map
  localparam logic [ApbAddrW-1:0] RegLock = 16'h008;
  localparam logic [ApbAddrW-1:0] RegIrqRoutes = 16'h800;
  localparam logic [ApbAddrW-1:0] RegRasWindow = 16'hC00;
  localparam logic [ApbAddrW-1:0] RegRasControl = 16'hFC0;
  localparam logic [ApbAddrW-1:0] RegRasEscal = 16'hFC4;
  localparam logic [ApbAddrW-1:0] RegRasAck = 16'hFC8;
  localparam logic [ApbAddrW-1:0] RegRasStatus = 16'hFCC;
  localparam int unsigned RasStride = 'h20;
  localparam int unsigned OffErrStatus = 'h00;
  localparam int unsigned OffErrAddrLo = 'h04;
  localparam int unsigned OffErrAddrHi = 'h08;
  localparam int unsigned OffErrSyndrome = 'h0C;
  localparam int unsigned OffErrTimeLo = 'h10;
  localparam int unsigned OffErrTimeHi = 'h14;
  localparam int unsigned OffErrCount = 'h18;
  localparam int unsigned OffErrBucket = 'h1C;
  localparam int unsigned OffCredits = 16'h0C;
  localparam int unsigned OffBorrow = 16'h14;
  localparam int unsigned OffPairHeadroom = 16'h18;

  // record sources
  localparam int unsigned SrcMismatch = 0;
  localparam int unsigned SrcTimeout = 1;
  localparam int unsigned SrcFence = 2;
  localparam int unsigned SrcFirewall = 3;
  localparam int unsigned SrcCkpt = 4;
  localparam int unsigned SrcIoLog = 5;
  localparam int unsigned SrcMgr = 6;
  localparam int unsigned SrcSbuf = 28;
  localparam int unsigned SrcFifo = 29;

  localparam int unsigned SevCorrected = 0;
  localparam int unsigned SevUncorrected = 1;
  localparam int unsigned SevFatal = 2;
  localparam int unsigned RasIrqId = 63;
  localparam int unsigned RasOutputDelay = 2;
  localparam int unsigned CkptIndexStride = 128;

  typedef struct {
    logic [31:0]     status;
    longint unsigned addr;
    logic [7:0]      syndrome;
    longint unsigned stamp;
    logic [31:0]     count;
    logic [31:0]     bucket;
  } ras_rec_t;

  // reset release and port events, cycle 0 means not seen since the last mark
  longint unsigned release_cycle;
  bit              rst_q;
  logic [NumPairs-1:0] nmi_q;
  logic            fault_q;
  logic            halt_q        [NumPairs];
  longint unsigned nmi_rise      [NumPairs];
  longint unsigned nmi_fall      [NumPairs];
  longint unsigned fault_fall;
  longint unsigned halt_rise     [NumPairs];
  int unsigned     halts_seen    [NumPairs];
  int unsigned     restarts_seen [NumPairs];
  int unsigned     irq_pulses    [NumCores];
  longint unsigned irq_first     [NumCores];
  irq_id_t         irq_last_id   [NumCores];
  longint unsigned ckpt_taken    [NumCores];
  longint unsigned markers_seen  [NumCores];

  initial release_cycle = 0;

  always @(posedge clk) begin
    rst_q <= rst_n;
    // the release takes effect at the third edge after rst_n rises (Reset)
    if (rst_n && !rst_q) release_cycle = cycle + 2;
    for (int p = 0; p < NumPairs; p++) begin
      if (rst_n && nmi[p] && !nmi_q[p] && nmi_rise[p] == 0) nmi_rise[p] = cycle;
      if (rst_n && !nmi[p] && nmi_q[p] && nmi_fall[p] == 0) nmi_fall[p] = cycle;
      if (ctrl_out[2*p].halt && !halt_q[p]) begin
        halts_seen[p]++;
        halt_rise[p] = cycle;
      end
      halt_q[p] = ctrl_out[2*p].halt;
      if (ctrl_out[2*p].restart || ctrl_out[2*p+1].restart) restarts_seen[p]++;
    end
    if (rst_n && !fault_n && fault_q && fault_fall == 0) fault_fall = cycle;
    nmi_q <= nmi;
    fault_q <= fault_n;
    for (int c = 0; c < NumCores; c++) begin
      if (ctrl_out[c].irq_valid) begin
        irq_pulses[c]++;
        irq_last_id[c] = ctrl_out[c].irq_id;
        if (irq_first[c] == 0) irq_first[c] = cycle;
      end
      if (ctrl_in[c].ckpt_valid && ctrl_out[c].ckpt_ready) ckpt_taken[c]++;
      if (ctrl_in[c].marker) markers_seen[c]++;
    end
  end

  task automatic clear_marks();
    for (int p = 0; p < NumPairs; p++) begin
      nmi_rise[p] = 0;
      nmi_fall[p] = 0;
      halts_seen[p] = 0;
      restarts_seen[p] = 0;
      halt_rise[p] = 0;
    end
    fault_fall = 0;
    for (int c = 0; c < NumCores; c++) begin
      irq_pulses[c] = 0;
      irq_first[c]  = 0;
    end
  endtask

  initial begin
    for (int p = 0; p < NumPairs; p++) halt_q[p] = 0;
    for (int c = 0; c < NumCores; c++) begin
      ckpt_taken[c]   = 0;
      markers_seen[c] = 0;
    end
    clear_marks();
  end

  // the block's cycle counter is 0 in the first cycle after the synchronized release, which
  // comes at the second rising edge after rst_ni rises; an event at the edge that ends the
  // cycle with count t is taken to be detected at tb cycle release_cycle + t + 1
  function automatic longint unsigned stamp_cycle(longint unsigned stamp);
    return release_cycle + stamp + 1;
  endfunction

  function automatic logic [ApbAddrW-1:0] rec_reg(int unsigned source, int unsigned off);
    return RegRasWindow + ApbAddrW'(RasStride * source + off);
  endfunction

  task automatic read_record(int unsigned source, output ras_rec_t rec);
    logic [31:0] lo, hi;
    u_apb.read(rec_reg(source, OffErrStatus), rec.status);
    u_apb.read(rec_reg(source, OffErrAddrLo), lo);
    u_apb.read(rec_reg(source, OffErrAddrHi), hi);
    rec.addr = {24'(0), hi[7:0], lo};
    u_apb.read(rec_reg(source, OffErrSyndrome), hi);
    rec.syndrome = hi[7:0];
    u_apb.read(rec_reg(source, OffErrTimeLo), lo);
    u_apb.read(rec_reg(source, OffErrTimeHi), hi);
    rec.stamp = {hi, lo};
    u_apb.read(rec_reg(source, OffErrCount), rec.count);
    u_apb.read(rec_reg(source, OffErrBucket), rec.bucket);
    $display("[%0d] record %0d: status 0x%03h (valid %0b overflow %0b severity %0d kind %0d) addr 0x%0h syndrome 0x%02h stamp %0d (cycle %0d) count %0d threshold %0d bucket %0d/%0d/%0d",
             cycle, source, rec.status, rec.status[0], rec.status[1], rec.status[3:2],
             rec.status[8:4], rec.addr, rec.syndrome, rec.stamp, stamp_cycle(rec.stamp),
             rec.count[15:0], rec.count[31:16], rec.bucket[15:0], rec.bucket[23:16],
             rec.bucket[31:24]);
  endtask

  function automatic string kind_name(logic [4:0] kind);
    err_kind_e value;
    value = err_kind_e'(kind);
    return value.name();
  endfunction

  // valid record of one kind and severity
  function automatic void expect_record(ras_rec_t rec, int unsigned source, err_kind_e kind,
                                        int unsigned severity);
    if (!rec.status[0]) begin
      fail($sformatf("record %0d holds no error, expected %s", source, kind.name()));
      return;
    end
    if (rec.status[8:4] != kind)
      fail($sformatf(
           "record %0d kind %0d (%s), expected %0d (%s)",
           source,
           rec.status[8:4],
           kind_name(
               rec.status[8:4]
           ),
           kind,
           kind.name()
           ));
    if (rec.status[3:2] != severity)
      fail($sformatf(
           "record %0d severity %0d, expected %0d", source, rec.status[3:2], severity));
  endfunction

  function automatic logic [31:0] inject_word(inj_target_e target, int unsigned pair,
                                              bit on_checker, bit double_bit, int unsigned bit_pos);
    return 32'h1 | (32'(target) << 4) | (32'(pair) << 8) | (32'(on_checker) << 12) |
        (32'(double_bit) << 13) | (32'(bit_pos & 'h7f) << 16);
  endfunction

  task automatic inject(inj_target_e target, int unsigned pair, bit on_checker, bit double_bit,
                        int unsigned bit_pos);
    $display("[%0d] ERR_INJECT %s pair %0d core %0d %s bit %0d", cycle, target.name(), pair,
             on_checker, double_bit ? "double" : "single", bit_pos);
    u_apb.write(RegErrInject, inject_word(target, pair, on_checker, double_bit, bit_pos));
  endtask

  // arm clears once the flip is placed
  task automatic wait_injected(int unsigned limit, output bit done);
    logic [31:0] value;
    longint unsigned start;
    start = cycle;
    done  = 0;
    while (cycle - start < limit) begin
      u_apb.read(RegErrInject, value);
      if (!value[0]) begin
        done = 1;
        $display("[%0d] ERR_INJECT arm cleared after %0d cycles", cycle, cycle - start);
        return;
      end
      repeat (4) @(posedge clk);
    end
    fail($sformatf("ERR_INJECT still armed %0d cycles after the write", limit));
  endtask

  // poll a record until it holds an error
  task automatic wait_record(int unsigned source, int unsigned limit, output ras_rec_t rec);
    logic [31:0] value;
    longint unsigned start;
    start = cycle;
    value = '0;
    while (cycle - start < limit && !value[0]) begin
      u_apb.read(rec_reg(source, OffErrStatus), value);
      if (!value[0]) repeat (4) @(posedge clk);
    end
    if (!value[0]) fail($sformatf("record %0d still empty after %0d cycles", source, limit));
    read_record(source, rec);
  endtask

  task automatic set_ras_policy(int unsigned irq_pair, bit irq_en, int unsigned nmi_delay,
                                int unsigned fault_delay);
    u_apb.write(RegRasControl, (32'(irq_en) << 8) | 32'(irq_pair));
    u_apb.write(RegRasEscal, (32'(fault_delay) << 16) | 32'(nmi_delay & 'hffff));
  endtask

  // the run begins as run_programs does, without waiting for the end
  task automatic start_run();
    load_programs();
    do_reset(5);
    @(posedge clk);
    configure();
  endtask

  // the committed checkpoint of a pair's main core gets a flip, then an upset in the open
  // epoch rolls the pair back onto it; returns the halt cycle of that rollback
  task automatic place_ckpt_error(int unsigned pair, bit double_bit, int unsigned bit_pos,
                                  output longint unsigned halt_cycle, output bit placed,
                                  output int unsigned flipped_epoch);
    longint unsigned stream_at, taken_at;
    logic [31:0] commits_k, commits_now;
    bit done;
    int unsigned core;
    core = 2 * pair;
    placed = 0;
    halt_cycle = 0;

    // arm while no checkpoint stream of the core is in flight and its next marker is far,
    // so the next checkpoint write is word 0 of the next epoch's checkpoint
    forever begin
      @(posedge clk);
      if (ckpt_taken[core] == longint'(CkptWords) * markers_seen[core] &&
          !ctrl_in[core].ckpt_valid && ctrl_out[core].limit > ctrl_in[core].retired + 96)
        break;
    end
    stream_at = markers_seen[core];
    taken_at  = ckpt_taken[core];

    // marker m (from 1) ends epoch m - 1, numbered modulo 16
    flipped_epoch = int'(stream_at % 16);
    inject(InjCkpt, pair, 1'b0, double_bit, bit_pos);
    if (markers_seen[core] != stream_at || ckpt_taken[core] != taken_at)
      fail("test setup: a checkpoint stream began while ERR_INJECT was written");

    // the flip goes into the checkpoint of the next marker; read the commit count during
    // that stream, when every older epoch has committed and this one cannot yet
    while (markers_seen[core] == stream_at) @(posedge clk);
    $display("[%0d] pair %0d marker at count %0d takes the flipped checkpoint", cycle, pair,
             ctrl_in[core].retired);
    u_apb.read(pair_reg(pair, OffCommits), commits_k);
    wait_injected(20000, done);
    if (!done) return;
    do begin
      repeat (4) @(posedge clk);
      u_apb.read(pair_reg(pair, OffCommits), commits_now);
    end while (commits_now == commits_k && ctrl_in[core].retired < traces[pair].n);
    if (commits_now != commits_k + 1) begin
      fail($sformatf(
           "test setup: pair %0d commits went from %0d to %0d", pair, commits_k, commits_now));
      return;
    end
    $display("[%0d] pair %0d committed the flipped checkpoint (commits %0d)", cycle, pair,
             commits_now);

    // an upset in the next store of the main core, while the next epoch is still open
    if (markers_seen[core] != stream_at + 1)
      fail($sformatf("test setup: pair %0d ended the next epoch before its flipped one committed",
                     pair));
    fault_kind[core] = FaultData;
    fault_point[core] = ctrl_in[core].retired;
    fault_bit[core] = 3;
    fault_armed[core] = 1;
    begin
      int unsigned halts_before;
      longint unsigned start;
      halts_before = halts_seen[pair];
      start  = cycle;
      while (halts_seen[pair] == halts_before && cycle - start < 20000) @(posedge clk);
      if (halts_seen[pair] == halts_before) begin
        fail($sformatf("pair %0d: the upset never rolled the pair back", pair));
        return;
      end
      halt_cycle = halt_rise[pair];
    end
    u_apb.read(pair_reg(pair, OffCommits), commits_now);
    if (commits_now != commits_k + 1) begin
      fail($sformatf(
           "test setup: pair %0d committed again (%0d) before the upset was detected",
           pair,
           commits_now
           ));
      return;
    end
    placed = 1;
  endtask

  // use case 5: fatal checkpoint error, NMI and fault_n deadlines, fence
  task automatic uc5_escalation_test();
    int unsigned pair;
    longint unsigned halt_cycle, detect_cycle;
    bit placed;
    int unsigned flipped_epoch;
    ras_rec_t rec, fence_rec;
    logic [31:0] value;
    if (!$value$plusargs("pair=%d", pair)) pair = 0;
    if (pair >= NumPairs) begin
      fail($sformatf("pair %0d is not in the build", pair));
      return;
    end
    select_pairs("stream", NumPairs);
    for (int p = 0; p < NumPairs; p++) budget[p] = 512;
    start_run();
    clear_marks();
    start_cores();
    while (ctrl_in[2*pair].retired < 1500) @(posedge clk);
    place_ckpt_error(pair, 1'b1, 9, halt_cycle, placed, flipped_epoch);
    if (!placed) finish_test();

    // the detection cycle is derived from the record's timestamp and the reset release, and
    // must fall in the restore read that follows the halt seen at the control port
    repeat (200) @(posedge clk);
    read_record(pair * 7 + SrcCkpt, rec);
    expect_record(rec, pair * 7 + SrcCkpt, ErrCkptEcc, SevFatal);
    if (rec.syndrome == 0) fail("fatal checkpoint record has a zero syndrome");
    // core number x 128 + word index, word 0 being the first written after arming
    if (rec.addr != CkptIndexStride * 2 * pair)
      fail($sformatf("checkpoint record index %0d, expected %0d (core %0d, word 0)", rec.addr,
                     CkptIndexStride * 2 * pair, 2 * pair));
    detect_cycle = stamp_cycle(rec.stamp);
    $display("halt at %0d, detection at %0d by the timestamp, NMI at %0d, fault_n at %0d",
             halt_cycle, detect_cycle, nmi_rise[pair], fault_fall);
    if (detect_cycle + 2 < halt_cycle || detect_cycle > halt_cycle + 16)
      fail($sformatf(
           "timestamp gives detection at cycle %0d, outside the restore read after the halt at %0d",
           detect_cycle,
           halt_cycle
           ));
    if (nmi_rise[pair] == 0) fail($sformatf("nmi_o[%0d] never rose", pair));
    else if (nmi_rise[pair] > detect_cycle + FatalNmiCycles)
      fail($sformatf("nmi_o[%0d] rose %0d cycles after detection, limit %0d", pair,
                     nmi_rise[pair] - detect_cycle, FatalNmiCycles));
    else begin
      $display("NMI %0d cycles after detection", nmi_rise[pair] - detect_cycle);
      if (nmi_rise[pair] != detect_cycle + RasOutputDelay)
        fail($sformatf("nmi_o[%0d] %0d cycles after the report, the timing table gives %0d", pair,
                       nmi_rise[pair] - detect_cycle, RasOutputDelay));
    end
    if (fault_fall == 0) fail("fault_no never fell");
    else if (fault_fall > detect_cycle + FatalFaultCycles)
      fail($sformatf("fault_no fell %0d cycles after detection, limit %0d",
                     fault_fall - detect_cycle, FatalFaultCycles));
    else begin
      $display("fault_n %0d cycles after detection", fault_fall - detect_cycle);
      if (fault_fall != detect_cycle + RasOutputDelay)
        fail($sformatf("fault_no %0d cycles after the report, the timing table gives %0d",
                       fault_fall - detect_cycle, RasOutputDelay));
    end
    for (int p = 0; p < NumPairs; p++)
    if (p != pair && nmi_rise[p] != 0) fail($sformatf("nmi_o[%0d] rose for pair %0d's error", p,
                                                      pair));

    u_apb.read(RegRasStatus, value);
    if (value[3:0] != 4'(1 << pair) || !value[8])
      fail($sformatf("RAS_STATUS 0x%08h, expected nmi bit %0d and fault", value, pair));
    u_apb.read(pair_reg(pair, OffStatus), value);
    if (!value[1] || !value[2])
      fail($sformatf("pair %0d status 0x%08h, expected fenced and halted", pair, value));
    read_record(pair * 7 + SrcFence, fence_rec);
    expect_record(fence_rec, pair * 7 + SrcFence, ErrFence, SevFatal);
    if (fence_rec.addr != (flipped_epoch + 1) % 16)
      fail($sformatf("fence record names epoch %0d, the oldest uncommitted is %0d", fence_rec.addr,
                     (flipped_epoch + 1) % 16));

    // the acknowledge of a fatal error lowers NMI and leaves fault_n
    u_apb.write(RegRasAck, 32'(1) << pair);
    repeat (3) @(posedge clk);
    if (nmi[pair] !== 1'b0) fail($sformatf("nmi_o[%0d] still high after RAS_ACK", pair));
    if (fault_n !== 1'b0) fail("fault_no released by RAS_ACK");

    // the other pairs run to their end, the fenced pair never restarts
    pair_on[pair] = 0;
    wait_done();
    for (int p = 0; p < NumPairs; p++) if (pair_on[p]) void'(refs[p].compare_image(memory));
    pair_on[pair] = 1;
    if (restarts_seen[pair] != 0)
      fail($sformatf("pair %0d restarted %0d times after the fatal error", pair,
                     restarts_seen[pair]));
    if (fault_fall != 0 && fault_n !== 1'b0) fail("fault_no rose again before reset");
  endtask

  // the ras interrupts that the core models took are expected in their handler logs
  task automatic take_irq_logs();
    for (int p = 0; p < NumPairs; p++) if (pair_on[p]) refs[p].irq_expected = irq_taken[2*p];
  endtask

  // corrected error in one storage: count, threshold interrupt, data intact
  task automatic ras_corrected_test();
    int unsigned pair, target_value, source;
    bit reads_once;
    inj_target_e target;
    err_kind_e kind;
    bit done;
    ras_rec_t rec;
    longint unsigned armed_at;
    if (!$value$plusargs("pair=%d", pair)) pair = 0;
    if (!$value$plusargs("target=%d", target_value)) target_value = 1;
    target = inj_target_e'(target_value);
    reads_once = target inside {InjCkpt, InjSkew, InjRepl};
    case (target)
      InjSbuf: begin
        source = SrcSbuf;
        kind   = ErrSbufEcc;
      end
      InjCkpt: begin
        source = pair * 7 + SrcCkpt;
        kind   = ErrCkptEcc;
      end
      InjSkew, InjRepl: begin
        source = SrcFifo;
        kind   = ErrFifoEcc;
      end
      InjIoLog, InjIrqLog: begin
        source = pair * 7 + SrcIoLog;
        kind   = ErrIoLogEcc;
      end
      default: begin
        fail($sformatf("the specification names no record source for target %s", target.name()));
        finish_test();
      end
    endcase
    select_pairs("basic", NumPairs);
    // the checkpoint flip needs a store right after its commit, so that pair streams
    if (target == InjCkpt) program_of[pair] = "stream";
    if (target == InjIoLog) begin
      select_pairs("io_loop", NumPairs);
      dev_regions = 1;
    end
    for (int p = 0; p < NumPairs; p++) budget[p] = 512;
    start_run();
    u_apb.write(rec_reg(source, OffErrCount), 32'h1 << 16);
    set_ras_policy(pair, 1'b1, 16'hffff, 16'hffff);
    clear_marks();
    start_cores();
    while (ctrl_in[2*pair].retired < 600) @(posedge clk);
    armed_at = cycle;
    if (target == InjCkpt) begin
      longint unsigned halt_cycle;
      bit placed;
      int unsigned flipped_epoch;
      place_ckpt_error(pair, 1'b0, 9, halt_cycle, placed, flipped_epoch);
      if (!placed) finish_test();
    end else begin
      // the ras interrupt of a first corrected error makes the interrupt log entry
      if (target == InjIrqLog) begin
        u_apb.write(rec_reg(SrcFifo, OffErrCount), 32'h1 << 16);
        inject(InjSkew, pair, 1'b0, 1'b0, 5);
        wait_injected(2000, done);
        if (!done) finish_test();
      end
      inject(target, pair, 1'b0, 1'b0, 9);
      wait_injected(20000, done);
      if (!done) finish_test();
      if (target == InjIrqLog && irq_pulses[2*pair] == 0)
        fail("test setup: the interrupt log took its flip before any interrupt was delivered");

      // log entries are read only by a replay
      if (target == InjIoLog || target == InjIrqLog) begin
        fault_kind[2*pair] = FaultData;
        fault_point[2*pair] = ctrl_in[2*pair].retired;
        fault_bit[2*pair] = 3;
        fault_armed[2*pair] = 1;
      end
    end
    wait_record(source, 40000, rec);
    expect_record(rec, source, kind, SevCorrected);
    // a fifo word and a checkpoint word are read once; a line or a log entry can be read again
    // and each read corrects and counts
    if (rec.count[15:0] == 0 || (reads_once && rec.count[15:0] != 1))
      fail($sformatf("record %0d counts %0d corrected errors for one flip", source,
                     rec.count[15:0]));
    if (rec.syndrome == 0) fail($sformatf("record %0d has a zero syndrome", source));
    if (target == InjSkew && pair_of(rec.addr) != int'(pair))
      fail($sformatf("skew FIFO record address 0x%0h is not in pair %0d's window", rec.addr, pair));
    if (target == InjCkpt && rec.addr != CkptIndexStride * 2 * pair)
      fail($sformatf("checkpoint record index %0d, expected %0d (core %0d, word 0)", rec.addr,
                     CkptIndexStride * 2 * pair, 2 * pair));
    if (target == InjRepl && rec.addr != 0)
      fail($sformatf("replication FIFO record address 0x%0h, expected 0", rec.addr));

    // the store buffer flip goes into any pair's next write, the record names its word
    if (target == InjSbuf && (pair_of(rec.addr) < 0 || refs[pair_of(rec.addr)] == null ||
                              !refs[pair_of(rec.addr)].hist.exists(rec.addr)))
      fail($sformatf("store buffer record address 0x%0h is no word that a program stores",
                     rec.addr));
    if (stamp_cycle(rec.stamp) + 2 < armed_at || stamp_cycle(rec.stamp) > cycle)
      fail($sformatf("record %0d timestamp %0d outside the test window", source, rec.stamp));

    // the threshold of 1 raises the ras interrupt at pair's cores, both in one cycle
    repeat (3000) @(posedge clk);
    if (irq_pulses[2*pair] == 0) fail($sformatf("no interrupt delivered to pair %0d", pair));
    else if (irq_first[2*pair] != irq_first[2*pair+1] || irq_last_id[2*pair] != irq_last_id[2*pair+1])
      fail($sformatf("interrupt to pair %0d differs between its cores", pair));
    else if (irq_last_id[2*pair] != RasIrqId)
      fail($sformatf("ras interrupt delivered with id %0d, expected %0d", irq_last_id[2*pair],
                     RasIrqId));
    else
      $display("ras interrupt id %0d first delivered at %0d, record stamped at %0d",
               irq_last_id[2*pair], irq_first[2*pair], stamp_cycle(rec.stamp));
    for (int p = 0; p < NumPairs; p++)
    if (p != pair && irq_pulses[2*p] != 0)
      fail($sformatf("pair %0d got an interrupt routed to pair %0d", p, pair));

    wait_done();
    take_irq_logs();
    check_memory();
    for (int p = 0; p < NumPairs; p++)
    if (nmi_rise[p] != 0) fail($sformatf("nmi_o[%0d] rose for a corrected error", p));
    if (fault_fall != 0) fail("fault_no fell for a corrected error");
    read_record(source, rec);
    if (rec.count[15:0] == 0 || (reads_once && rec.count[15:0] != 1))
      fail($sformatf("record %0d counts %0d corrected errors at the end", source,
                     rec.count[15:0]));
  endtask

  // corrected-error storm on the compare fifos: bucket climbs to its limit, then leaks
  task automatic ras_storm_test();
    int unsigned pair, errors_made, limit, leak;
    ras_rec_t rec;
    logic [31:0] value;
    longint unsigned storm_end, period;
    int unsigned level_end;
    bit done;
    pair  = NumPairs > 1 ? 1 : 0;
    limit = 8;
    leak  = 2;
    period = 256 * leak;
    select_pairs("stream", NumPairs);
    for (int p = 0; p < NumPairs; p++) budget[p] = 512;
    start_run();
    u_apb.write(rec_reg(SrcFifo, OffErrBucket), (32'(leak) << 24) | (32'(limit) << 16));
    set_ras_policy(pair, 1'b1, 16'hffff, 16'hffff);
    clear_marks();
    start_cores();
    while (ctrl_in[2*pair].retired < 600) @(posedge clk);

    // errors come faster than one leak period
    errors_made = 0;
    while (errors_made < 12) begin
      inject(InjSkew, pair, 1'b0, 1'b0, 5 + errors_made);
      wait_injected(2000, done);
      if (!done) finish_test();
      errors_made++;
      do begin
        repeat (2) @(posedge clk);
        u_apb.read(rec_reg(SrcFifo, OffErrCount), value);
      end while (value[15:0] < errors_made && ctrl_in[2*pair].retired < traces[pair].n);
    end
    storm_end = cycle;
    read_record(SrcFifo, rec);
    expect_record(rec, SrcFifo, ErrFifoEcc, SevCorrected);
    if (rec.count[15:0] != errors_made)
      fail($sformatf("fifo record counts %0d corrected errors, %0d were injected",
                     rec.count[15:0], errors_made));
    if (!rec.status[1]) fail("fifo record shows no overflow after several errors");
    level_end = rec.bucket[15:0];
    $display("storm of %0d errors in %0d cycles, bucket level %0d, limit %0d",
             errors_made, storm_end - stamp_cycle(rec.stamp), level_end, limit);
    begin
      int unsigned leaks;
      leaks = int'((storm_end - stamp_cycle(rec.stamp)) / period) + 1;
      if (level_end > errors_made || level_end + leaks < errors_made || level_end < limit)
        fail($sformatf("bucket level %0d after %0d errors in %0d cycles, leak period %0d",
                       level_end, errors_made, storm_end - stamp_cycle(rec.stamp), period));
    end
    if (irq_pulses[2*pair] == 0) begin
      repeat (500) @(posedge clk);
      if (irq_pulses[2*pair] == 0) fail("bucket reached its limit and no interrupt came");
    end

    // the level drops by one every leak x 256 cycles
    begin
      longint unsigned start;
      int unsigned level_before;
      start = cycle;
      level_before = level_end;
      while (level_before > 0 && cycle - start < period * (level_end + 2)) begin
        repeat (period / 2) @(posedge clk);
        u_apb.read(rec_reg(SrcFifo, OffErrBucket), value);
        if (value[15:0] > level_before) fail("bucket level rose with no new error");
        level_before = value[15:0];
      end
      if (level_before != 0)
        fail($sformatf("bucket still at %0d after %0d cycles of leaking", level_before,
                       cycle - start));
      else if (cycle - start + period < period * level_end ||
               cycle - start > period * level_end + period / 2 + 16)
        fail($sformatf("bucket of %0d drained in %0d cycles, leak period %0d", level_end,
                       cycle - start, period));
      else $display("bucket of %0d drained in %0d cycles", level_end, cycle - start);
    end
    wait_done();
    take_irq_logs();
    check_memory();
    if (fault_fall != 0) fail("fault_no fell for corrected errors");
  endtask

  // uncorrected error: interrupt, NMI after nmi_delay, fault_n after fault_delay; an
  // acknowledge at +stage=0 (before NMI) or 1 (before fault_n) stops it, 2 lets it run
  task automatic ras_escalation_test();
    int unsigned pair, stage;
    int unsigned nmi_delay, fault_delay;
    ras_rec_t rec;
    longint unsigned detect_cycle, ack_cycle;
    logic [31:0] value;
    bit done;
    if (!$value$plusargs("stage=%d", stage)) stage = 2;
    pair = NumPairs > 1 ? 1 : 0;
    nmi_delay = 100;
    fault_delay = 120;
    select_pairs("stream", NumPairs);
    for (int p = 0; p < NumPairs; p++) budget[p] = 512;
    start_run();
    set_ras_policy(pair, 1'b1, nmi_delay, fault_delay);
    clear_marks();
    start_cores();
    while (ctrl_in[2*pair].retired < 600) @(posedge clk);
    inject(InjSkew, pair, 1'b0, 1'b1, 7);
    wait_injected(2000, done);
    if (!done) finish_test();
    wait_record(SrcFifo, 2000, rec);
    expect_record(rec, SrcFifo, ErrFifoEcc, SevUncorrected);
    if (pair_of(rec.addr) != int'(pair))
      fail($sformatf("skew FIFO record address 0x%0h is not in pair %0d's window", rec.addr, pair));
    detect_cycle = stamp_cycle(rec.stamp);
    if (halts_seen[pair] == 0) begin
      repeat (20) @(posedge clk);
      if (halts_seen[pair] == 0) fail("uncorrectable fifo error did not roll the pair back");
    end

    if (stage == 0) begin
      u_apb.write(RegRasAck, 32'(1) << pair);
      ack_cycle = cycle;
      $display("acknowledged %0d cycles after detection", ack_cycle - detect_cycle);
      if (ack_cycle >= detect_cycle + nmi_delay) fail("test setup: acknowledge came too late");
    end else begin
      while (nmi_rise[pair] == 0 && cycle < detect_cycle + nmi_delay + 40) @(posedge clk);
      if (stage == 1 && fault_fall != 0) fail("fault_n asserted before the NMI");
      if (nmi_rise[pair] == 0) fail($sformatf("nmi_o[%0d] not raised after nmi_delay", pair));
      else begin
        $display("NMI %0d cycles after detection, nmi_delay %0d", nmi_rise[pair] - detect_cycle,
                 nmi_delay);
        if (nmi_rise[pair] != detect_cycle + RasOutputDelay + nmi_delay)
          fail($sformatf("NMI %0d cycles after the report, the timing table gives %0d + nmi_delay %0d",
                         nmi_rise[pair] - detect_cycle, RasOutputDelay, nmi_delay));
        u_apb.read(RegRasStatus, value);
        if (value[3:0] != 4'(1 << pair)) fail($sformatf("RAS_STATUS 0x%08h during NMI", value));
      end
      if (stage == 1) begin
        u_apb.write(RegRasAck, 32'(1) << pair);
        ack_cycle = cycle;
        repeat (3) @(posedge clk);
        if (nmi[pair] !== 1'b0) fail("NMI still asserted after RAS_ACK");
      end else begin
        while (fault_fall == 0 && cycle < nmi_rise[pair] + fault_delay + 40) @(posedge clk);
        if (fault_fall == 0) fail("fault_no not asserted after fault_delay");
        else begin
          $display("fault_n %0d cycles after NMI, fault_delay %0d", fault_fall - nmi_rise[pair],
                   fault_delay);
          if (fault_fall != nmi_rise[pair] + fault_delay)
            fail($sformatf("fault_n %0d cycles after NMI, fault_delay %0d",
                           fault_fall - nmi_rise[pair], fault_delay));
        end
        u_apb.write(RegRasAck, 32'(1) << pair);
        repeat (3) @(posedge clk);
        if (nmi[pair] !== 1'b0) fail("NMI still asserted after RAS_ACK");
      end
    end

    // nothing escalates past the stage that was acknowledged
    repeat (nmi_delay + fault_delay + 200) @(posedge clk);
    if (stage == 0 && nmi_rise[pair] != 0) fail("NMI raised after an acknowledge in time");
    if (stage < 2 && fault_fall != 0) fail("fault_n asserted after an acknowledge in time");
    if (stage == 2 && fault_n !== 1'b0) fail("fault_n released before reset");
    u_apb.read(RegRasStatus, value);
    if (value[8] != (stage == 2)) fail($sformatf("RAS_STATUS 0x%08h at the end", value));
    if (value[3:0] != 0) fail($sformatf("RAS_STATUS 0x%08h shows NMI after RAS_ACK", value));
    for (int p = 0; p < NumPairs; p++)
    if (p != pair && nmi_rise[p] != 0) fail($sformatf("nmi_o[%0d] rose", p));

    // the first step of the chain is the ras interrupt at the pair
    if (irq_pulses[2*pair] == 0 || irq_last_id[2*pair] != RasIrqId)
      fail($sformatf("no ras interrupt (id %0d) delivered to pair %0d for the uncorrected error",
                     RasIrqId, pair));
    wait_done();
    take_irq_logs();
    check_memory();
  endtask

  // reset while an NMI waits for its fault delay, then an APB access in the first cycle
  task automatic ras_reset_mid_test();
    int unsigned pair;
    ras_rec_t rec;
    logic [31:0] value;
    bit err, done;
    longint unsigned start;
    pair = NumPairs > 1 ? 1 : 0;
    select_pairs("stream", NumPairs);
    for (int p = 0; p < NumPairs; p++) budget[p] = 512;
    start_run();
    set_ras_policy(pair, 1'b1, 30, 400);
    clear_marks();
    start_cores();
    while (ctrl_in[2*pair].retired < 600) @(posedge clk);
    inject(InjSkew, pair, 1'b0, 1'b1, 7);
    wait_injected(2000, done);
    if (!done) finish_test();
    start = cycle;
    while (nmi_rise[pair] == 0 && cycle - start < 400) @(posedge clk);
    if (nmi_rise[pair] == 0) fail("test setup: no NMI to interrupt with a reset");
    repeat (50) @(posedge clk);

    stop_cores();
    $display("[%0d] reset with NMI asserted", cycle);
    do_reset(3);
    // the setup phase falls in the first cycle after the synchronized release
    repeat (3) @(posedge clk);
    start = cycle;
    u_apb.access(RegRasStatus, 1'b0, '0, value, err);
    $display("first-cycle RAS_STATUS read took %0d cycles, 0x%08h, PSLVERR %0b", cycle - start,
             value, err);
    if (err || value != 0) fail($sformatf("first-cycle RAS_STATUS 0x%08h PSLVERR %0b", value, err));
    // setup, access and the window's two wait states
    if (cycle - start != 4)
      fail($sformatf("first-cycle RAS_STATUS read took %0d cycles, expected 4", cycle - start));
    if (nmi !== '0 || fault_n !== 1'b1) fail("NMI or fault_n active after reset");
    read_record(SrcFifo, rec);
    if (rec.status != 0 || rec.stamp != 0) fail("record survived the reset");
    clear_marks();
    for (int p = 0; p < NumPairs; p++) if (pair_on[p]) refs[p].reset();
    reload_memory();
    configure();
    start_cores();
    wait_done();
    take_irq_logs();
    check_memory();
    if (nmi_rise[pair] != 0 || fault_fall != 0) fail("escalation resumed after reset");
  endtask

  // every locked field refuses a change after LOCK, unlocked fields still take writes
  task automatic check_locked_write(logic [ApbAddrW-1:0] addr, logic [31:0] flip, string name);
    logic [31:0] old_value, new_value;
    u_apb.read(addr, old_value);
    u_apb.write(addr, old_value ^ flip, 1'b1);
    u_apb.read(addr, new_value);
    if (new_value != old_value)
      fail($sformatf("locked %s changed from 0x%08h to 0x%08h", name, old_value, new_value));
  endtask

  task automatic check_open_write(logic [ApbAddrW-1:0] addr, logic [31:0] value, logic [31:0] mask,
                                  string name);
    logic [31:0] after;
    u_apb.write(addr, value);
    u_apb.read(addr, after);
    if ((after & mask) != (value & mask))
      fail($sformatf("%s reads 0x%08h after writing 0x%08h", name, after, value));
  endtask

  task automatic ras_lock_test();
    logic [31:0] value;
    select_pairs("basic", NumPairs);
    start_run();
    for (int p = 0; p < NumPairs; p++) begin
      u_apb.write(pair_reg(p, OffBorrow), 32'h0001_0020);
      u_apb.write(pair_reg(p, OffCredits), 32'd6);
    end
    u_apb.write(RegLock, 32'h1);
    u_apb.read(RegLock, value);
    if (!value[0]) fail("LOCK does not read back as set");
    u_apb.write(RegLock, 32'h0);
    u_apb.read(RegLock, value);
    if (!value[0]) fail("writing 0 cleared LOCK");

    for (int p = 0; p < NumPairs; p++) begin
      check_locked_write(pair_reg(p, OffCtrl), 32'h0000_0010, $sformatf("PAIR_CTRL[%0d].domain", p));
      check_locked_write(pair_reg(p, OffWeight), 32'h0000_0003, $sformatf("PAIR_WEIGHT[%0d]", p));
      check_locked_write(pair_reg(p, OffCredits), 32'h0000_0001, $sformatf("PAIR_CREDITS[%0d]", p));
      check_locked_write(pair_reg(p, OffLineLimit), 32'h0000_0040,
                         $sformatf("PAIR_LINE_LIMIT[%0d]", p));
      check_locked_write(pair_reg(p, OffBorrow), 32'h0000_0001, $sformatf("PAIR_BORROW[%0d].limit",
                                                                          p));
      check_locked_write(pair_reg(p, OffBorrow), 32'h0001_0000, $sformatf("PAIR_BORROW[%0d].en", p));

      // a write that keeps the locked fields, and the unlocked fields
      u_apb.read(pair_reg(p, OffCtrl), value);
      u_apb.write(pair_reg(p, OffCtrl), value & ~32'h1);
      u_apb.read(pair_reg(p, OffCtrl), value);
      if (value[0]) fail($sformatf("PAIR_CTRL[%0d].enable did not clear under LOCK", p));
      u_apb.write(pair_reg(p, OffCtrl), value | 32'h1);
      u_apb.read(pair_reg(p, OffCtrl), value);
      if (!value[0] || value[7:4] != 4'(p))
        fail($sformatf("PAIR_CTRL[%0d] 0x%08h after re-enabling under LOCK", p, value));
      check_open_write(pair_reg(p, OffBudget), 32'h0000_0300, 32'h00ff_ffff,
                       $sformatf("PAIR_BUDGET[%0d]", p));
      check_open_write(pair_reg(p, OffPairHeadroom), 32'h0000_0020, 32'hff, $sformatf(
                       "PAIR_HEADROOM[%0d]", p));
      check_open_write(pair_reg(p, OffTimeout), 32'h0000_2000, 32'hffff, $sformatf(
                       "PAIR_TIMEOUT[%0d]", p));
    end
    for (int r = 0; r < NumRegions; r++) begin
      check_locked_write(RegFwBase + ApbAddrW'(16 * r), 32'h0000_0100, $sformatf("FW_BASE[%0d]", r));
      check_locked_write(RegFwBase + ApbAddrW'(16 * r + 4), 32'h0000_0100, $sformatf("FW_LIMIT[%0d]",
                                                                                     r));
      check_locked_write(RegFwBase + ApbAddrW'(16 * r + 8), 32'h0000_8000, $sformatf("FW_ALLOW[%0d]",
                                                                                     r));
      for (int b = 0; b < 3; b++)
      check_locked_write(RegFwBase + ApbAddrW'(16 * r + 12), 32'(1) << b, $sformatf(
                         "FW_ATTR[%0d] bit %0d", r, b));
    end
    check_open_write(RegIrqRoutes + 16'd4 * 16'd9, 32'h0000_0001 | (32'(NumPairs - 1) << 8), 32'h301,
                     "IRQ_ROUTE[9]");
    check_open_write(RegErrInject, 32'h0000_3120 & ~32'(NumPairs > 1 ? 0 : 32'h100), 32'h007f_3370,
                     "ERR_INJECT without arm");
    check_open_write(RegRasControl, 32'h0000_0100, 32'h0000_0103, "RAS_CTRL");
    check_open_write(RegRasEscal, 32'h0030_0020, 32'hffff_ffff, "RAS_ESCAL");
    if (NumPairs < 4) begin
      u_apb.write(RegRasControl, 32'h0000_0100 | 32'(NumPairs), 1'b1);
      u_apb.read(RegRasControl, value);
      if (value != 32'h0000_0100) fail($sformatf("RAS_CTRL 0x%08h after a refused pair", value));
    end
    check_open_write(rec_reg(SrcFifo, OffErrCount), 32'h0005_0000, 32'hffff_0000, "ERR_COUNT[29]");
    check_open_write(rec_reg(SrcSbuf, OffErrBucket), 32'h0304_0000, 32'hffff_0000,
                     "ERR_BUCKET[28]");

    // the locked configuration still runs, and reset opens the lock again
    start_cores();
    wait_done();
    take_irq_logs();
    check_memory();
    stop_cores();
    do_reset(4);
    repeat (2) @(posedge clk);
    u_apb.read(RegLock, value);
    if (value[0]) fail("LOCK survived reset");
    check_open_write(pair_reg(0, OffWeight), 32'h0000_0005, 32'hff, "PAIR_WEIGHT[0] after reset");
  endtask

  // every register's reset value, from the register tables and the C header
  task automatic reg_reset_test();
    string build, path, command, line, name;
    int fd, rc, got;
    int unsigned count, checked;
    logic [31:0] addr, reset, mask, value;
    bit err;
    build = NumPairs > 1 ? "large" : "small";
    path = $sformatf("build/regs/%s.txt", build);
    command = $sformatf("python3 dv/env/reg_table.py --build %s --out %s", build, path);
    rc = $system(command);
    if (rc != 0) fail($sformatf("%s exited %0d: the register tables and the header disagree",
                                command, rc));
    do_reset(5);
    repeat (2) @(posedge clk);
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    got = $fscanf(fd, "%d", count);
    checked = 0;
    for (int unsigned i = 0; i < count; i++) begin
      got = $fscanf(fd, "%h %h %h %s", addr, reset, mask, name);
      if (got != 4) begin
        fail($sformatf("%s: line %0d unparsed", path, i + 2));
        break;
      end
      u_apb.access(ApbAddrW'(addr), 1'b0, '0, value, err);
      if (name == "unmapped") begin
        if (!err) fail($sformatf("read of unmapped 0x%03h got no PSLVERR", addr));
      end else if (err) begin
        fail($sformatf("read of %s at 0x%03h got PSLVERR", name, addr));
      end else if (value != reset) begin
        fail($sformatf("%s at 0x%03h reads 0x%08h after reset, expected 0x%08h", name, addr,
                       value, reset));
      end
      checked++;
    end
    $fclose(fd);
    $display("%0d register addresses read after reset", checked);
    if (checked == 0) fail("no register checked");
  endtask

  // fence record of a pair fenced by failed replays, stamped within the run
  task automatic check_fence_record(int unsigned pair, longint unsigned run_start);
    ras_rec_t rec;
    read_record(pair * 7 + SrcFence, rec);
    expect_record(rec, pair * 7 + SrcFence, ErrFence, SevFatal);
    if (stamp_cycle(rec.stamp) < run_start || stamp_cycle(rec.stamp) > cycle)
      fail($sformatf("fence record stamped at cycle %0d, outside the run (%0d to %0d)",
                     stamp_cycle(rec.stamp), run_start, cycle));
    else if (halt_rise[pair] != 0 && stamp_cycle(rec.stamp) + 2 < halt_rise[pair])
      fail($sformatf("fence record stamped at cycle %0d, before the last halt at %0d",
                     stamp_cycle(rec.stamp), halt_rise[pair]));
    read_record(pair * 7 + SrcMismatch, rec);
    expect_record(rec, pair * 7 + SrcMismatch, ErrMmSig, SevUncorrected);
    if (!rec.status[1]) fail("mismatch record of the fenced pair shows no overflow");

    // a fence is fatal
    if (nmi_rise[pair] == 0 || fault_fall == 0)
      fail($sformatf("fence of pair %0d raised no NMI or fault_n (NMI at %0d, fault_n at %0d)",
                     pair, nmi_rise[pair], fault_fall));
  endtask

  // corrected count, bucket level and status of one record
  task automatic expect_corrected(int unsigned source, int unsigned count, bit overflow,
                                  string when);
    ras_rec_t rec;
    read_record(source, rec);
    expect_record(rec, source, ErrSbufEcc, SevCorrected);
    if (rec.count[15:0] != count || rec.bucket[15:0] != count)
      fail($sformatf("%s: record %0d counts %0d with bucket level %0d, the reference gives %0d",
                     when, source, rec.count[15:0], rec.bucket[15:0], count));
    if (rec.status[1] != overflow)
      fail($sformatf("%s: record %0d overflow %0b, expected %0b", when, source, rec.status[1],
                     overflow));
    if (rec.syndrome == 0) fail($sformatf("%s: record %0d has a zero syndrome", when, source));
  endtask

  // two copies of one line in two ways of the store buffer, each with a flipped word, are
  // read by one load; every flipped word is then read once more by the drain
  task automatic ras_sbuf_copies_test();
    int unsigned pair;
    longint signed first, second, other, load;
    longint unsigned word_addr, start;
    logic [31:0] value, commits_before, commits_after;
    ras_rec_t rec;
    bit done;
    if (!$value$plusargs("pair=%d", pair)) pair = 0;
    if (pair >= NumPairs) begin
      fail($sformatf("pair %0d is not in the build", pair));
      return;
    end
    select_pairs("ecc_copies", NumPairs);
    for (int p = 0; p < NumPairs; p++) pair_on[p] = p == pair;
    load_programs();

    // the first store ends the first epoch of instructions, the second opens the next one
    first = -1;
    second = -1;
    other = -1;
    load = -1;
    for (int unsigned i = 0; i < traces[pair].n; i++) begin
      rec_t step;
      step = traces[pair].recs[i];
      if (step.kind == KindStore && first < 0) first = i;
      else if (step.kind == KindStore && second < 0) second = i;
      else if (step.kind == KindStore && other < 0) other = i;
      else if (step.kind == KindLoad && other >= 0 && load < 0) load = i;
    end
    if (first < 0 || second != first + 1 || other < 0 || load < 0 ||
        traces[pair].recs[first].addr != traces[pair].recs[second].addr ||
        traces[pair].recs[load].addr != traces[pair].recs[first].addr) begin
      fail("program ecc_copies has not the expected stores and load");
      return;
    end
    word_addr = traces[pair].recs[first].addr;
    budget[pair] = int'(first) + 1;

    // slow checkpoint streams keep the first epoch uncommitted until the load has read
    ckpt_gap_pct = 85;
    do_reset(5);
    @(posedge clk);
    configure();
    u_apb.write(rec_reg(SrcSbuf, OffErrCount), 32'h0);
    inject(InjSbuf, pair, 1'b0, 1'b0, 3);
    start_cores();
    while (ctrl_in[2*pair].retired == 0) @(posedge clk);
    u_apb.read(pair_reg(pair, OffCommits), commits_before);

    // the first flip goes into the first copy, the second into the other copy
    wait_injected(20000, done);
    if (!done) finish_test();
    if (ctrl_in[2*pair].retired <= first) fail("test setup: the first flip came before the store");
    inject(InjSbuf, pair, 1'b0, 1'b0, 3);
    if (ctrl_in[2*pair].retired >= other)
      fail("test setup: the second flip was armed after the store that writes the second copy");
    wait_injected(20000, done);
    if (!done) finish_test();
    u_apb.read(rec_reg(SrcSbuf, OffErrStatus), value);
    if (value[0]) fail($sformatf("record %0d holds an error before the load, status 0x%03h",
                                 SrcSbuf, value));

    // the load reads both copies at once
    start = cycle;
    while (ctrl_in[2*pair].retired <= load && cycle - start < 20000) @(posedge clk);
    u_apb.read(pair_reg(pair, OffCommits), commits_after);
    if (commits_after != commits_before)
      fail($sformatf("test setup: pair %0d committed %0d epochs before the load read both copies",
                     pair, commits_after - commits_before));
    mgr_hold_b = 1;
    repeat (8) @(posedge clk);
    expect_corrected(SrcSbuf, 2, 1'b1, "after the load of both copies");
    read_record(SrcSbuf, rec);
    if (rec.addr != word_addr)
      fail($sformatf("record %0d address 0x%0h, the word is at 0x%0h", SrcSbuf, rec.addr,
                     word_addr));

    // a cleared record takes the first drain alone, the second one sets overflow
    u_apb.write(rec_reg(SrcSbuf, OffErrStatus), 32'h3);
    u_apb.read(rec_reg(SrcSbuf, OffErrStatus), value);
    if (value[1:0] != 0) fail($sformatf("record %0d status 0x%03h after clearing", SrcSbuf, value));
    ckpt_gap_pct = 0;
    start = cycle;
    while (memory.read_byte(word_addr) != 8'h44 && cycle - start < 20000) @(posedge clk);
    repeat (16) @(posedge clk);
    expect_corrected(SrcSbuf, 3, 1'b0, "after the drain of the first copy");
    if (memory.read_byte(word_addr) != 8'h44)
      fail($sformatf("memory byte 0x%0h = 0x%02h after the first copy drained, expected 0x44",
                     word_addr, memory.read_byte(word_addr)));
    mgr_hold_b = 0;
    wait_done();
    check_memory();
    read_counters();
    expect_corrected(SrcSbuf, 4, 1'b1, "at the end");
    for (int p = 0; p < NumPairs; p++)
      if (nmi[p] !== 1'b0) fail($sformatf("nmi_o[%0d] raised for corrected errors", p));
    if (fault_n !== 1'b1) fail("fault_no fell for corrected errors");
  endtask

  // a double flip that puts one bit into each word of the interrupt log entry (+bit_pos 71, the
  // count word's last check bit and ID bit 0, or 85, the ID's last check bit and count bit 0):
  // both words are corrected, each error counts once, the empty record takes two errors in one
  // cycle and so sets overflow, and the interrupt reaches both cores with its own ID (+pair)
  localparam int unsigned IrqLogWordBit = 39;

  task automatic ras_irq_log_double_test();
    int unsigned pair, bit_pos, source, id, pulses;
    longint unsigned start;
    logic [31:0] status;
    ras_rec_t rec;
    bit done;
    pair = first_pair_arg();
    if (!$value$plusargs("bit_pos=%d", bit_pos)) bit_pos = 71;
    source = 7 * pair + SrcIoLog;
    id = pair;
    select_pairs("irq_traffic", NumPairs);
    for (int p = 0; p < NumPairs; p++) budget[p] = 512;
    io_prepare();
    irq_prepare();
    io_start();
    irq_configure_all();
    set_ras_policy(pair, 1'b0, 16'hffff, 16'hffff);
    clear_marks();
    u_apb.read(rec_reg(source, OffErrStatus), status);
    if (status[0])
      fail($sformatf("record %0d holds an error before the flip, status 0x%03h", source, status));
    inject(InjIrqLog, pair, 1'b0, 1'b1, bit_pos);
    repeat (1000) @(posedge clk);
    pulses = irq_pulses[2*pair];
    irq_raise(id);
    start = cycle;
    while (irq_pulses[2*pair] == pulses && cycle - start < 20000) @(posedge clk);
    if (irq_pulses[2*pair] == pulses) begin
      fail($sformatf("interrupt %0d never delivered to pair %0d", id, pair));
      dump_status();
      finish_test();
    end
    if (irq_last_id[2*pair] != id || irq_last_id[2*pair+1] != id)
      fail($sformatf(
           "interrupt %0d delivered to pair %0d with ids %0d and %0d",
           id,
           pair,
           irq_last_id[2*pair],
           irq_last_id[2*pair+1]
           ));
    wait_injected(2000, done);
    if (!done) finish_test();

    repeat (16) @(posedge clk);
    read_record(source, rec);
    expect_record(rec, source, ErrIoLogEcc, SevCorrected);
    if (rec.count[15:0] != 2 || rec.bucket[15:0] != 2)
      fail($sformatf(
           "record %0d counts %0d with bucket level %0d for one corrected error in each word, expected 2 and 2",
           source,
           rec.count[15:0],
           rec.bucket[15:0]
           ));
    if (!rec.status[1])
      fail($sformatf("record %0d took two errors in one cycle and shows no overflow", source));
    if (!rec.addr[IrqLogWordBit] || (rec.addr & ~(64'h1 << IrqLogWordBit)) > 1)
      fail($sformatf("record %0d address 0x%0h names no interrupt log word", source, rec.addr));
    if (rec.syndrome == 0) fail($sformatf("record %0d has a zero syndrome", source));

    // the corrected entry is held until its epoch commits, and counts nothing more
    io_finish();
    irq_finish(1);
    read_record(source, rec);
    if (rec.count[15:0] != 2 || rec.bucket[15:0] != 2)
      fail($sformatf(
           "record %0d counts %0d with bucket level %0d at the end, expected 2 and 2",
           source,
           rec.count[15:0],
           rec.bucket[15:0]
           ));
    for (int p = 0; p < NumPairs; p++)
      if (nmi_rise[p] != 0) fail($sformatf("nmi_o[%0d] rose for corrected errors", p));
    if (fault_fall != 0) fail("fault_no fell for corrected errors");
    for (int p = 0; p < NumPairs; p++) begin
      u_apb.read(pair_reg(p, OffStatus), status);
      if (status[1]) fail($sformatf("pair %0d fenced, status 0x%08h", p, status));
    end
  endtask
