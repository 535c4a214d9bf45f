`timescale 1ns / 1ps

module tb_ras;
  import eb_pkg::*;

  localparam int unsigned MaxCycles = 400000;
  localparam int NumPorts = 8 * NumPairs + 4;
  localparam int SbufPort = 6 * NumPairs;
  localparam int CkptPort = SbufPort + 1;
  localparam int DrainPort = CkptPort + NumPairs;
  localparam int FwdPort = DrainPort + 1;
  localparam int IrqPort = DrainPort + 2;
  localparam int EpochPort = DrainPort + 3;
  localparam int CtrlSlot = 30;
  localparam int Corrected = 0;
  localparam int Uncorrected = 1;
  localparam int Fatal = 2;

  // cycles from the event at the unit's input to nmi_o and fault_no, for a fatal error; the
  // detecting unit adds one register stage in front
  localparam int FatalInputLatency = 2;
  localparam int DetectStage = 1;

  logic                       clk;
  logic                       rst_n;
  regwin_req_t                req;
  regwin_rsp_t                rsp;
  err_evt_t    [NumPairs-1:0] main_err;
  err_evt_t    [NumPairs-1:0] chk_err;
  err_evt_t    [NumPairs-1:0] mismatch;
  err_evt_t    [NumPairs-1:0] cmp_ecc;
  err_evt_t    [NumPairs-1:0] epoch_err;
  err_evt_t    [NumPairs-1:0] epoch_mismatch;
  err_evt_t    [NumPairs-1:0] io_err;
  err_evt_t                   sbuf_ecc;
  err_evt_t    [NumPairs-1:0] ckpt_ecc;
  err_evt_t                   drain_err;
  err_evt_t                   fwd_err;
  err_evt_t                   irq_ecc;
  logic        [NumPairs-1:0] fatal_in;
  logic        [NumPairs-1:0] nmi;
  logic                       fault_n;
  logic                       ras_irq;
  pair_t                      ras_pair;

  eb_ras dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .req_i           (req),
      .rsp_o           (rsp),
      .main_err_i      (main_err),
      .chk_err_i       (chk_err),
      .mismatch_i      (mismatch),
      .cmp_ecc_i       (cmp_ecc),
      .epoch_err_i     (epoch_err),
      .epoch_mismatch_i(epoch_mismatch),
      .io_err_i        (io_err),
      .sbuf_ecc_i      (sbuf_ecc),
      .ckpt_ecc_i      (ckpt_ecc),
      .drain_err_i     (drain_err),
      .fwd_err_i       (fwd_err),
      .irq_ecc_i       (irq_ecc),
      .fatal_i         (fatal_in),
      .nmi_o           (nmi),
      .fault_no        (fault_n),
      .ras_irq_o       (ras_irq),
      .ras_pair_o      (ras_pair)
  );

  // model of one record
  typedef struct {
    bit              valid;
    bit              overflow;
    int              sev;
    int              kind;
    longint unsigned addr;
    int              syndrome;
    longint unsigned stamp;
    int unsigned     hi_latch;
    int              count;
    int              threshold;
    int              level;
    int              limit;
    int              leak;
    int              timer;
  } rec_t;

  // one routed error
  typedef struct {
    bit              valid;
    int              src;
    int              pair;
    int              sev;
    int              kind;
    longint unsigned addr;
    int              syndrome;
    bit              multi;
    int              extra;
  } hit_t;

  rec_t                   rec           [      30];
  hit_t                   prev          [NumPorts];
  bit                     prev_fatal    [NumPairs];
  longint unsigned        prev_stamp;
  longint unsigned        cyc;
  int                     irq_pair;
  bit                     irq_en;
  int                     nmi_delay;
  int                     fault_delay;
  bit                     pend          [NumPairs];
  bit                     m_nmi         [NumPairs];
  longint unsigned        pend_since    [NumPairs];
  longint unsigned        nmi_since     [NumPairs];
  bit                     m_fault;
  bit                     m_irq;
  bit                     limit_irq;

  // the window registers a request and acts on it at the next edge
  regwin_req_t            req_m;

  // expected answer of the request of the last cycle
  bit                     rsp_due;
  logic            [31:0] rsp_data;
  bit                     rsp_err;
  int                     rsp_addr;

  int                     cycle;
  int                     errors;
  int                     checks;
  int                     seed;
  int                     rate;
  int                     corr_bias;
  bit                     traffic;
  int                     irq_pulses;
  int                     nmi_rises;
  int                     fault_falls;
  int                     fatal_checked;
  int                     reads_checked;

  function automatic int rnd(int n);
    return (n <= 1) ? 0 : int'($urandom % n);
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic bit exists(int s);
    return (s < 7 * NumPairs) || (s == 28) || (s == 29);
  endfunction

  function automatic logic [31:0] byte_mask(logic [3:0] strb);
    logic [31:0] m;
    for (int b = 0; b < 4; b++) m[8*b+:8] = {8{strb[b]}};
    return m;
  endfunction

  function automatic bit is_ckpt(int port);
    return port >= CkptPort && port < DrainPort;
  endfunction

  // routing as the source table and the errors table give it
  function automatic hit_t route(int port, err_evt_t e);
    hit_t h;
    int   p;
    h.valid    = e.valid;
    h.addr     = longint'(e.addr);
    h.syndrome = int'(e.syndrome);
    h.kind     = int'(e.kind);
    h.sev      = Uncorrected;
    h.multi    = e.multi || (e.corr_extra != 0);
    h.extra    = int'(e.corr_extra);
    if (port < SbufPort) begin
      p = port / 6;
      h.pair = p;
      case (port % 6)
        0, 1: h.src = 7 * p + 3;
        2: begin
          if (e.kind == ErrTimeout) h.src = 7 * p + 1;
          else if (e.kind == ErrFifoEcc) h.src = 29;
          else h.src = 7 * p;
        end
        3: begin
          h.src  = 29;
          h.kind = int'(ErrFifoEcc);
          h.sev  = e.corrected ? Corrected : Uncorrected;
        end
        4: begin
          h.src = 7 * p + 2;
          h.sev = Fatal;
        end
        default: begin
          if (e.kind == ErrIoLogEcc) begin
            h.src = 7 * p + 5;
            h.sev = e.corrected ? Corrected : Fatal;
          end else begin
            h.src = 7 * p + 6;
          end
        end
      endcase
    end else if (port >= EpochPort) begin
      h.pair = port - EpochPort;
      h.src  = 7 * h.pair;
    end else if (is_ckpt(port)) begin
      // the port, not the report, names the pair
      h.pair = port - CkptPort;
      h.src  = 7 * h.pair + 4;
      h.kind = int'(ErrCkptEcc);
      h.sev  = e.corrected ? Corrected : Fatal;
    end else begin
      h.pair = int'(e.pair);
      case (port)
        SbufPort: begin
          h.src  = 28;
          h.kind = int'(ErrSbufEcc);
          h.sev  = e.corrected ? Corrected : ((e.kind == ErrSbufEcc) ? Fatal : Uncorrected);
        end
        DrainPort: h.src = 7 * h.pair + ((e.kind == ErrMgrResp) ? 6 : 3);
        FwdPort:   h.src = 7 * h.pair + 6;
        default: begin
          h.src = 7 * h.pair + 5;
          h.sev = e.corrected ? Corrected : Fatal;
        end
      endcase
    end
    return h;
  endfunction

  function automatic err_evt_t port_evt(int port);
    if (port < SbufPort) begin
      case (port % 6)
        0: return main_err[port/6];
        1: return chk_err[port/6];
        2: return mismatch[port/6];
        3: return cmp_ecc[port/6];
        4: return epoch_err[port/6];
        default: return io_err[port/6];
      endcase
    end
    if (is_ckpt(port)) return ckpt_ecc[port-CkptPort];
    if (port >= EpochPort) return epoch_mismatch[port-EpochPort];
    case (port)
      SbufPort:  return sbuf_ecc;
      DrainPort: return drain_err;
      FwdPort:   return fwd_err;
      default:   return irq_ecc;
    endcase
  endfunction

  // register value seen by a read
  function automatic logic [31:0] reg_value(int slot, int r);
    logic [31:0] v;
    v = '0;
    if (slot < 30) begin
      if (!exists(slot)) return '0;
      case (r)
        0:
        v = 32'(rec[slot].valid) | (32'(rec[slot].overflow) << 1) | (32'(rec[slot].sev) << 2) |
            (32'(rec[slot].kind) << 4);
        1: v = rec[slot].addr[31:0];
        2: v = 32'(rec[slot].addr[39:32]);
        3: v = 32'(rec[slot].syndrome);
        4: v = rec[slot].stamp[31:0];
        5: v = rec[slot].hi_latch;
        6: v = 32'(rec[slot].count) | (32'(rec[slot].threshold) << 16);
        default:
        v = 32'(rec[slot].level) | (32'(rec[slot].limit) << 16) | (32'(rec[slot].leak) << 24);
      endcase
    end else if (slot == CtrlSlot) begin
      case (r)
        0: v = 32'(irq_pair) | (32'(irq_en) << 8);
        1: v = 32'(nmi_delay) | (32'(fault_delay) << 16);
        3: begin
          for (int p = 0; p < NumPairs; p++) v[p] = m_nmi[p];
          v[8] = m_fault;
        end
        default: v = '0;
      endcase
    end
    return v;
  endfunction

  function automatic bit reg_error(int slot, int r, bit write, logic [31:0] merged, int addr);
    if (addr % 4 != 0) return 1;
    if (slot < 30) return write && exists(slot) && (r >= 1 && r <= 5);
    if (slot == CtrlSlot) begin
      case (r)
        0: return write && (int'(merged[1:0]) >= NumPairs);
        1, 2: return 0;
        3: return write;
        default: return 1;
      endcase
    end
    return 1;
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < 30; s++) rec[s] = '{default: 0};
    for (int i = 0; i < NumPorts; i++) prev[i] = '{default: 0};
    for (int p = 0; p < NumPairs; p++) begin
      prev_fatal[p] = 0;
      pend[p] = 0;
      m_nmi[p] = 0;
      pend_since[p] = 0;
      nmi_since[p] = 0;
    end
    prev_stamp = 0;
    cyc = 0;
    irq_pair = 0;
    irq_en = 0;
    nmi_delay = 256;
    fault_delay = 256;
    m_fault = 0;
    m_irq = 0;
    limit_irq = 0;
    rsp_due = 0;
    req_m = '0;
  endfunction

  // one clock edge of the model: the request of this cycle, then the errors of the last one
  function automatic void model_step();
    int          slot;
    int          r;
    logic [31:0] cur;
    logic [31:0] mask;
    logic [31:0] merged;
    bit          err;
    bit          wr;
    bit          ack             [NumPairs];
    bit          uncorr          [NumPairs];
    bit          fatal           [NumPairs];
    bit          clr_valid       [      30];
    bit          clr_over        [      30];
    bit          wr_count        [      30];
    bit          wr_bucket       [      30];
    bit          rd_lo           [      30];
    logic [31:0] wval            [      30];
    bit          irq_now;
    bit          irq_limit_now;
    bit          irq_en_old;
    int          nmi_delay_old;
    int          fault_delay_old;

    for (int p = 0; p < NumPairs; p++) begin
      ack[p] = 0;
      uncorr[p] = 0;
      fatal[p] = prev_fatal[p];
    end
    for (int s = 0; s < 30; s++) begin
      clr_valid[s] = 0;
      clr_over[s] = 0;
      wr_count[s] = 0;
      wr_bucket[s] = 0;
      rd_lo[s] = 0;
      wval[s] = '0;
    end
    irq_en_old = irq_en;
    nmi_delay_old = nmi_delay;
    fault_delay_old = fault_delay;

    // register request
    rsp_due = 0;
    if (req_m.valid) begin
      slot     = int'(req_m.addr[9:5]);
      r        = int'(req_m.addr[4:2]);
      cur      = reg_value(slot, r);
      mask     = byte_mask(req_m.strb);
      merged   = (cur & ~mask) | (req_m.wdata & mask);
      wr       = req_m.write;
      err      = reg_error(slot, r, wr, merged, int'(req_m.addr));
      rsp_due  = 1;
      rsp_err  = err;
      rsp_data = (wr || err) ? '0 : cur;
      rsp_addr = int'(req_m.addr);
      if (!err && slot < 30 && exists(slot)) begin
        if (!wr && r == 4) rd_lo[slot] = 1;
        if (wr && r == 0) begin
          clr_valid[slot] = req_m.wdata[0] && mask[0];
          clr_over[slot]  = req_m.wdata[1] && mask[1];
        end
        if (wr && r == 6) begin
          wr_count[slot] = 1;
          wval[slot] = merged;
        end
        if (wr && r == 7) begin
          wr_bucket[slot] = 1;
          wval[slot] = merged;
        end
      end
      if (!err && wr && slot == CtrlSlot) begin
        case (r)
          0: begin
            irq_pair = int'(merged[1:0]);
            irq_en   = merged[8];
          end
          1: begin
            nmi_delay   = int'(merged[15:0]);
            fault_delay = int'(merged[31:16]);
          end
          2: for (int p = 0; p < NumPairs; p++) ack[p] = req_m.wdata[p] && mask[p];
          default: ;
        endcase
      end
    end

    // records; a threshold or limit reached raises the interrupt a cycle after the record
    irq_now = limit_irq;
    irq_limit_now = 0;
    for (int s = 0; s < 30; s++) begin
      int hits;
      int first;
      int ncorr;
      int base;
      int old_level;
      int new_limit;
      int leak_now;
      if (!exists(s)) continue;
      hits  = 0;
      first = -1;
      ncorr = 0;
      for (int i = 0; i < NumPorts; i++) begin
        if (prev[i].valid && prev[i].src == s) begin
          hits++;
          if (prev[i].multi) hits++;
          if (first < 0) first = i;
          if (prev[i].sev == Corrected) ncorr++;
          ncorr += prev[i].extra;
        end
      end
      if (rd_lo[s]) rec[s].hi_latch = rec[s].stamp[63:32];
      if (clr_valid[s]) rec[s].valid = 0;
      if (clr_over[s]) rec[s].overflow = 0;
      if (hits > 0) begin
        if (!rec[s].valid) begin
          rec[s].valid    = 1;
          rec[s].overflow = hits > 1;
          rec[s].sev      = prev[first].sev;
          rec[s].kind     = prev[first].kind;
          rec[s].addr     = prev[first].addr;
          rec[s].syndrome = prev[first].syndrome;
          rec[s].stamp    = prev_stamp;
        end else begin
          rec[s].overflow = 1;
        end
      end

      // count and threshold
      base = rec[s].count;
      if (wr_count[s]) begin
        base = int'(wval[s][15:0]);
        rec[s].threshold = int'(wval[s][31:16]);
      end
      rec[s].count = (base + ncorr > 65535) ? 65535 : base + ncorr;
      if (ncorr > 0 && rec[s].threshold != 0 && base < rec[s].threshold &&
          rec[s].count >= rec[s].threshold)
        irq_limit_now = 1;

      // bucket
      old_level = rec[s].level;
      leak_now  = (rec[s].level > 0 && rec[s].leak > 0 && rec[s].timer + 1 >= rec[s].leak * 256);
      if (leak_now || rec[s].level == 0 || rec[s].leak == 0) rec[s].timer = 0;
      else rec[s].timer++;
      rec[s].level = rec[s].level + ncorr - leak_now;
      if (rec[s].level > 65535) rec[s].level = 65535;
      new_limit = rec[s].limit;
      if (wr_bucket[s]) begin
        new_limit   = int'(wval[s][23:16]);
        rec[s].leak = int'(wval[s][31:24]);
      end
      rec[s].limit = new_limit;
      if (ncorr > 0 && new_limit != 0 && old_level < new_limit && rec[s].level >= new_limit)
        irq_limit_now = 1;
    end

    // escalation, with the times at which each step becomes visible
    for (int i = 0; i < NumPorts; i++) begin
      if (prev[i].valid && prev[i].pair < NumPairs) begin
        if (prev[i].sev != Corrected) uncorr[prev[i].pair] = 1;
        if (prev[i].sev == Fatal) fatal[prev[i].pair] = 1;
      end
    end
    for (int p = 0; p < NumPairs; p++) begin
      longint unsigned now;
      now = cyc + 1;
      if (fatal[p]) uncorr[p] = 1;
      if (uncorr[p]) irq_now = 1;
      if (ack[p]) begin
        pend[p]  = 0;
        m_nmi[p] = 0;
      end else if (m_nmi[p]) begin
        if (!m_fault && now - nmi_since[p] >= longint'(fault_delay_old)) m_fault = 1;
      end else if (pend[p]) begin
        if (now - pend_since[p] >= longint'(nmi_delay_old)) begin
          m_nmi[p] = 1;
          nmi_since[p] = now;
          if (fault_delay_old == 0) m_fault = 1;
        end
      end
      if (uncorr[p] && !pend[p]) begin
        pend[p] = 1;
        pend_since[p] = now;
        if (nmi_delay_old == 0) begin
          m_nmi[p] = 1;
          nmi_since[p] = now;
          if (fault_delay_old == 0) m_fault = 1;
        end
      end
      if (fatal[p]) begin
        pend[p] = 1;
        m_fault = 1;
        if (!m_nmi[p]) begin
          m_nmi[p] = 1;
          nmi_since[p] = now;
        end
      end
    end
    m_irq = irq_en_old && irq_now;
    limit_irq = irq_limit_now;

    // errors of this cycle reach the records at the next edge
    for (int i = 0; i < NumPorts; i++) prev[i] = route(i, port_evt(i));
    for (int p = 0; p < NumPairs; p++) prev_fatal[p] = fatal_in[p];
    req_m = req;
    prev_stamp = cyc;
    cyc++;
  endfunction

  // clock
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // model edge and output checks
  bit nmi_seen[NumPairs];
  bit fault_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      // answer of the request of the last cycle
      if (rsp_due) begin
        checks++;
        reads_checked++;
        if (rsp.err !== rsp_err)
          fail($sformatf("window %h pslverr %b, expected %b", rsp_addr, rsp.err, rsp_err));
        else if (!rsp_err && rsp.rdata !== rsp_data)
          fail($sformatf("window %h read %h, expected %h", rsp_addr, rsp.rdata, rsp_data));
      end
      model_step();
    end
  end

  always @(negedge clk) begin
    if ($time == 0) begin
      // nothing is settled before the first edge
    end else if (!rst_n) begin
      if (nmi !== '0 || fault_n !== 1'b1 || ras_irq !== 1'b0)
        fail("nmi, fault_n or the interrupt active in reset");
    end else begin
      checks++;
      for (int p = 0; p < NumPairs; p++) begin
        if (nmi[p] !== m_nmi[p]) fail($sformatf("nmi[%0d] %b, expected %b", p, nmi[p], m_nmi[p]));
        if (nmi[p] && !nmi_seen[p]) nmi_rises++;
        nmi_seen[p] = nmi[p];
      end
      if (fault_n !== !m_fault) fail($sformatf("fault_n %b, expected %b", fault_n, !m_fault));
      if (!fault_n && !fault_seen) fault_falls++;
      fault_seen = !fault_n;
      if (ras_irq !== m_irq) fail($sformatf("ras interrupt %b, expected %b", ras_irq, m_irq));
      if (ras_irq) irq_pulses++;
      if (32'(ras_pair) != 32'(irq_pair)) fail("ras interrupt pair");
    end
  end

  // the window takes one request, the answer is read in the next cycle
  task automatic access (int addr, bit write, logic [31:0] wdata, logic [3:0] strb = 4'hf);
    @(negedge clk);
    req.valid = 1'b1;
    req.write = write;
    req.addr  = RegWinW'(addr);
    req.wdata = wdata;
    req.strb  = strb;
    @(negedge clk);
    req = '0;
  endtask

  task automatic read(int addr, output logic [31:0] data);
    access (addr, 1'b0, '0);
    @(negedge clk);
    data = rsp.rdata;
  endtask

  task automatic write(int addr, logic [31:0] data);
    access (addr, 1'b1, data);
  endtask

  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  // error stimulus
  function automatic err_evt_t make_evt(int port);
    err_evt_t e;
    bit counted;
    err_kind_e kinds_mm[10] = '{
        ErrMmAddr,
        ErrMmData,
        ErrMmStrb,
        ErrMmAttr,
        ErrMmEpoch,
        ErrMmRead,
        ErrMmMarker,
        ErrMmSig,
        ErrForced,
        ErrTimeout
    };
    e = '0;
    e.valid = 1'b1;
    e.addr = {8'($urandom), 32'($urandom)};
    e.syndrome = 8'($urandom);
    e.pair = pair_t'(rnd(NumPairs));
    if (port < SbufPort) begin
      e.pair = pair_t'(port / 6);
      case (port % 6)
        0, 1: begin
          case (rnd(
              3
          ))
            0: e.kind = ErrFirewall;
            1: e.kind = ErrDecode;
            default: e.kind = ErrBurst;
          endcase
        end
        2: e.kind = (rnd(6) == 0) ? ErrFifoEcc : kinds_mm[rnd(10)];
        3: begin
          e.kind = ErrFifoEcc;
          e.corrected = 1'b1;
        end
        4: e.kind = (rnd(2) == 0) ? ErrFence : ErrHaltTimeout;
        default: begin
          e.kind = (rnd(2) == 0) ? ErrIoLogEcc : ErrMgrResp;
          e.corrected = (e.kind == ErrIoLogEcc) && (rnd(100) < corr_bias);
        end
      endcase
    end else if (port >= EpochPort) begin
      e.pair = pair_t'(port - EpochPort);
      e.kind = (rnd(2) == 0) ? ErrMmMarker : ErrMmSig;
      e.addr = '0;
      e.syndrome = '0;
    end else if (is_ckpt(port)) begin
      e.pair = pair_t'(port - CkptPort);
      e.kind = ErrCkptEcc;
      e.corrected = rnd(100) < corr_bias;
    end else begin
      case (port)
        SbufPort: begin
          e.corrected = rnd(100) < corr_bias;
          e.kind = (e.corrected || rnd(2) == 0) ? ErrSbufEcc : ErrMmData;
        end
        DrainPort: e.kind = (rnd(2) == 0) ? ErrMgrResp : ErrFirewall;
        FwdPort:   e.kind = ErrMgrResp;
        default: begin
          e.kind = ErrIoLogEcc;
          e.corrected = rnd(100) < corr_bias;
        end
      endcase
    end

    // further errors of the same unit and cycle
    if (rnd(4) == 0) begin
      e.multi = 1'b1;
      if (port >= SbufPort) counted = port == SbufPort || is_ckpt(port);
      else counted = port % 6 == 3 || (port % 6 == 5 && e.kind == ErrIoLogEcc);
      if (counted) e.corr_extra = ErrCntW'(rnd(2 ** ErrCntW));
    end
    return e;
  endfunction

  // rate is in events per 10,000 cycles and port; fatal sources are kept rarer
  always @(negedge clk) begin
    for (int p = 0; p < NumPairs; p++) begin
      main_err[p]  <= '0;
      chk_err[p]   <= '0;
      mismatch[p]  <= '0;
      cmp_ecc[p]   <= '0;
      epoch_err[p] <= '0;
      io_err[p]    <= '0;
      epoch_mismatch[p] <= '0;
    end
    sbuf_ecc  <= '0;
    ckpt_ecc  <= '0;
    drain_err <= '0;
    fwd_err   <= '0;
    irq_ecc   <= '0;
    fatal_in  <= '0;
    if (traffic) begin
      for (int i = 0; i < NumPorts; i++) begin
        int r;
        r = (i < SbufPort && i % 6 == 4) ? rate / 20 : rate;
        if (rnd(10000) < r) begin
          err_evt_t e;
          e = make_evt(i);
          if (i < SbufPort) begin
            case (i % 6)
              0: main_err[i/6] <= e;
              1: chk_err[i/6] <= e;
              2: mismatch[i/6] <= e;
              3: cmp_ecc[i/6] <= e;
              4: epoch_err[i/6] <= e;
              default: io_err[i/6] <= e;
            endcase
          end else if (is_ckpt(i)) begin
            ckpt_ecc[i-CkptPort] <= e;
          end else if (i >= EpochPort) begin
            epoch_mismatch[i-EpochPort] <= e;
          end else begin
            case (i)
              SbufPort:  sbuf_ecc <= e;
              DrainPort: drain_err <= e;
              FwdPort:   fwd_err <= e;
              default:   irq_ecc <= e;
            endcase
          end
        end
      end
      for (int p = 0; p < NumPairs; p++) begin
        if (rnd(10000) < rate / 40) fatal_in[p] <= 1'b1;
      end
    end
  end

  // one event driven for one cycle
  task automatic inject(int port, err_evt_t e);
    @(negedge clk);
    #0.1;
    set_port(port, e);
  endtask

  function automatic void set_port(int port, err_evt_t e);
    if (port < SbufPort) begin
      case (port % 6)
        0: main_err[port/6] = e;
        1: chk_err[port/6] = e;
        2: mismatch[port/6] = e;
        3: cmp_ecc[port/6] = e;
        4: epoch_err[port/6] = e;
        default: io_err[port/6] = e;
      endcase
    end else if (is_ckpt(port)) begin
      ckpt_ecc[port-CkptPort] = e;
    end else if (port >= EpochPort) begin
      epoch_mismatch[port-EpochPort] = e;
    end else begin
      case (port)
        SbufPort:  sbuf_ecc = e;
        DrainPort: drain_err = e;
        FwdPort:   fwd_err = e;
        default:   irq_ecc = e;
      endcase
    end
  endfunction

  function automatic err_evt_t evt(err_kind_e kind, int pair, bit corrected);
    err_evt_t e;
    e = '0;
    e.valid = 1'b1;
    e.kind = kind;
    e.pair = pair_t'(pair);
    e.corrected = corrected;
    e.addr = {8'($urandom), 32'($urandom)};
    e.syndrome = 8'($urandom);
    return e;
  endfunction

  function automatic int rec_addr(int s, int r);
    return 'h20 * s + 4 * r;
  endfunction

  task automatic do_reset(int cycles);
    #0.3;
    rst_n = 1'b0;
    req   = '0;
    repeat (cycles) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
  endtask

  // cycles until a pin reaches a level, counted from the current negedge
  task automatic wait_nmi(int pair, int limit, output int cycles);
    cycles = 0;
    while (!nmi[pair] && cycles <= limit) begin
      @(negedge clk);
      cycles++;
    end
  endtask

  // fatal errors: nmi and fault_n of the pair within the deadlines, whatever the delays
  task automatic test_fatal();
    int ports[5] = '{0, 0, 0, 0, 0};
    for (int n = 0; n < 40; n++) begin
      int              p;
      int              kind;
      int              port;
      err_evt_t        e;
      int              to_nmi;
      int              to_fault;
      logic     [31:0] data;
      do_reset(2 + rnd(3));
      write('h3c4, 32'hffff_ffff);
      p = rnd(NumPairs);
      kind = rnd(5);
      ports[kind]++;
      case (kind)
        0: begin
          port = CkptPort + p;
          e = evt(ErrCkptEcc, p, 0);
        end
        1: begin
          port = SbufPort;
          e = evt(ErrSbufEcc, p, 0);
        end
        2: begin
          port = 6 * p + 4;
          e = evt(ErrFence, p, 0);
        end
        3: begin
          port = 6 * p + 5;
          e = evt(ErrIoLogEcc, p, 0);
        end
        default: begin
          port = IrqPort;
          e = evt(ErrIoLogEcc, p, 0);
        end
      endcase
      idle(rnd(20));
      inject(port, e);
      to_nmi   = -1;
      to_fault = -1;
      for (int t = 1; t <= 60; t++) begin
        @(negedge clk);
        if (nmi[p] && to_nmi < 0) to_nmi = t;
        if (!fault_n && to_fault < 0) to_fault = t;
      end
      if (to_nmi < 0) to_nmi = 1000;
      if (to_fault < 0) to_fault = 1000;
      fatal_checked++;
      if (to_nmi + DetectStage > FatalNmiCycles)
        fail($sformatf(
             "fatal error of pair %0d: nmi after %0d cycles from detection", p, to_nmi + DetectStage
             ));
      if (to_fault + DetectStage > FatalFaultCycles)
        fail($sformatf(
             "fatal error of pair %0d: fault_n after %0d cycles from detection",
             p,
             to_fault + DetectStage
             ));
      if (to_nmi != FatalInputLatency)
        fail($sformatf(
             "fatal nmi after %0d cycles from the input, expected %0d", to_nmi, FatalInputLatency));
      for (int q = 0; q < NumPairs; q++) begin
        if (q != p && nmi[q])
          fail($sformatf("nmi of pair %0d for a fatal error of pair %0d", q, p));
      end

      // the acknowledge drops nmi but fault_n stays low until reset
      write('h3c8, 32'(1) << p);
      idle(2);
      if (nmi[p] || fault_n) fail("acknowledge after a fatal error");
      read('h3cc, data);
      if (data[8] !== 1'b1 || data[p] !== 1'b0) fail($sformatf("RAS_STATUS %h after ack", data));
    end
    foreach (ports[k]) if (ports[k] == 0) fail($sformatf("fatal kind %0d never drawn", k));
  endtask

  function automatic void drive_ack(int p);
    req.valid = 1'b1;
    req.write = 1'b1;
    req.addr  = RegWinW'('h3c8);
    req.wdata = 32'(1) << p;
    req.strb  = 4'h1;
  endfunction

  // escalation with chosen delays, acknowledged or not
  task automatic test_escalation();
    for (int n = 0; n < 30; n++) begin
      int       p;
      int       nd;
      int       fd;
      int       ack_at;
      int       t;
      int       rise;
      int       fall;
      err_evt_t e;
      do_reset(2);
      p = rnd(NumPairs);
      nd = (n < 4) ? n % 3 : rnd(60);
      fd = (n < 3) ? 2 - n : ((n == 3) ? 0 : rnd(60));
      ack_at = (rnd(3) != 0) ? 1 + rnd(nd + fd + 5) : -1;
      write('h3c4, 32'(nd) | (32'(fd) << 16));
      write('h3c0, 32'(p) | (32'(1) << 8));
      e = evt(ErrMmData, p, 0);
      inject(6 * p + 2, e);
      @(negedge clk);
      rise = -1;
      fall = -1;

      // the window acts on a request at the edge after it takes it, so the acknowledge of
      // cycle ack_at is driven a cycle ahead
      if (ack_at == 1) drive_ack(p);
      for (t = 1; t < nd + fd + 40; t++) begin
        @(negedge clk);
        if (t + 1 == ack_at) drive_ack(p);
        else req = '0;
        if (nmi[p] && rise < 0) rise = t;
        if (!fault_n && fall < 0) fall = t;
      end
      req = '0;

      // nmi at nmi_delay after the interrupt, fault_n at fault_delay after nmi
      if (ack_at < 0 || ack_at > nd) begin
        if (rise != 1 + nd) fail($sformatf("nmi after %0d cycles, delay %0d", rise, nd));
      end else if (rise >= 0) begin
        fail($sformatf("nmi after an acknowledge at %0d, delay %0d", ack_at, nd));
      end
      if (ack_at < 0 || ack_at > nd + fd) begin
        if (fall != 1 + nd + fd)
          fail($sformatf("fault_n after %0d cycles, delays %0d and %0d", fall, nd, fd));
      end else if (fall >= 0) begin
        fail($sformatf("fault_n after an acknowledge at %0d, delays %0d and %0d", ack_at, nd, fd));
      end
    end
  endtask

  // corrected errors: counts, thresholds, the bucket and its leak
  task automatic test_corrected();
    logic [31:0] data;
    int          s;
    int          p;
    int          pulses_before;
    do_reset(2);
    write('h3c0, 32'h100);
    p = rnd(NumPairs);
    s = 7 * p + 4;
    write(rec_addr(s, 6), 32'd5 << 16);
    write(rec_addr(s, 7), (32'd1 << 24) | (32'd3 << 16));
    pulses_before = irq_pulses;
    for (int n = 0; n < 6; n++) begin
      inject(CkptPort + p, evt(ErrCkptEcc, p, 1));
      inject(CkptPort + p, '0);
      idle(3);
    end
    if (irq_pulses - pulses_before != 2)
      fail($sformatf("%0d interrupts for a threshold and a bucket limit", irq_pulses - pulses_before
           ));
    read(rec_addr(s, 6), data);
    if (data[15:0] != 16'd6) fail($sformatf("corrected count %0d, expected 6", data[15:0]));
    read(rec_addr(s, 0), data);
    if (data[3:0] != 4'b0011) fail($sformatf("ERR_STATUS %h after six corrected errors", data));

    // the level leaks one every 256 cycles
    read(rec_addr(s, 7), data);
    idle(256 * 3);
    read(rec_addr(s, 7), data);
    if (data[15:0] > 16'd3 || data[15:0] < 16'd2)
      fail($sformatf("bucket level %0d after 3 x 256 cycles", data[15:0]));
    idle(256 * 4);
    read(rec_addr(s, 7), data);
    if (data[15:0] != 16'd0) fail($sformatf("bucket level %0d, expected empty", data[15:0]));

    // clearing the record lets the next error in
    write(rec_addr(s, 0), 32'h3);
    inject(CkptPort + p, evt(ErrCkptEcc, p, 1));
    inject(CkptPort + p, '0);
    idle(2);
    read(rec_addr(s, 0), data);
    if (data[1:0] != 2'b01) fail($sformatf("ERR_STATUS %h after a clear", data));
  endtask

  // two errors for one empty record in one cycle: the lower port is kept and overflow is set
  task automatic test_same_cycle();
    for (int n = 0; n < 60; n++) begin
      int              p;
      int              q;
      int              s;
      int              first;
      int              second;
      err_evt_t        e_first;
      err_evt_t        e_second;
      logic     [31:0] status;
      logic     [31:0] addr_lo;
      p = rnd(NumPairs);
      q = rnd(NumPairs);
      case ((NumPairs == 1 && n % 6 == 4) ? 0 : n % 6)
        0: begin
          first = 6 * p;
          second = 6 * p + 1;
          s = 7 * p + 3;
          e_first = evt(ErrDecode, p, 0);
          e_second = evt(ErrFirewall, p, 0);
        end
        1: begin
          first = 6 * p + 1;
          second = DrainPort;
          s = 7 * p + 3;
          e_first = evt(ErrBurst, p, 0);
          e_second = evt(ErrFirewall, p, 0);
        end
        2: begin
          first = 6 * p + 5;
          second = IrqPort;
          s = 7 * p + 5;
          e_first = evt(ErrIoLogEcc, p, 1);
          e_second = evt(ErrIoLogEcc, p, 1);
        end
        3: begin
          first = 6 * p + 5;
          second = DrainPort;
          s = 7 * p + 6;
          e_first = evt(ErrMgrResp, p, 0);
          e_second = evt(ErrMgrResp, p, 0);
        end
        4: begin
          if (p == q) q = (p + 1) % NumPairs;
          first = 6 * ((p < q) ? p : q) + 3;
          second = 6 * ((p < q) ? q : p) + 3;
          s = 29;
          e_first = evt(ErrFifoEcc, p, 1);
          e_second = evt(ErrFifoEcc, q, 1);
        end
        default: begin
          first  = 6 * p + 2;
          second = 6 * q + 3;
          if (q < p) begin
            first  = 6 * q + 3;
            second = 6 * p + 2;
          end
          s = 29;
          e_first = evt(ErrFifoEcc, (q < p) ? q : p, q < p);
          e_second = evt(ErrFifoEcc, (q < p) ? p : q, !(q < p));
        end
      endcase
      write(rec_addr(s, 0), 32'h3);
      @(negedge clk);
      #0.1;
      set_port(first, e_first);
      set_port(second, e_second);
      idle(2);
      read(rec_addr(s, 0), status);
      read(rec_addr(s, 1), addr_lo);
      if (status[1:0] != 2'b11 || status[8:4] != 5'(e_first.kind) || addr_lo != e_first.addr[31:0])
        fail($sformatf(
             "source %0d after two errors in one cycle: status %h address %h", s, status, addr_lo));
    end
  endtask

  // one report standing for several errors, and corrected reports of two units for one record
  task automatic test_several();
    logic [31:0] data;
    int          kinds[4] = '{0, 0, 0, 0};
    for (int n = 0; n < 48; n++) begin
      int       p;
      int       q;
      int       s;
      int       port;
      int       second;
      int       total;
      int       pulses_before;
      bit       corrected;
      err_evt_t e;
      err_evt_t e_second;
      do_reset(2);
      p = rnd(NumPairs);
      corrected = rnd(3) != 0;
      second = -1;
      kinds[n%4]++;
      case (n % 4)
        0: begin
          port = SbufPort;
          s = 28;
          e = evt(ErrSbufEcc, p, corrected);
        end
        1: begin
          port = CkptPort + p;
          s = 7 * p + 4;
          e = evt(ErrCkptEcc, p, corrected);
        end
        2: begin
          port = 6 * p + 5;
          s = 7 * p + 5;
          e = evt(ErrIoLogEcc, p, corrected);
        end
        default: begin
          q = (NumPairs == 1) ? p : (p + 1 + rnd(NumPairs - 1)) % NumPairs;
          port = 6 * p + 3;
          s = 29;
          e = evt(ErrFifoEcc, p, 1);
          corrected = 1;
          if (q != p) begin
            second = 6 * q + 3;
            e_second = evt(ErrFifoEcc, q, 1);
            e_second.corr_extra = ErrCntW'(rnd(2 ** ErrCntW));
            e_second.multi = e_second.corr_extra != 0;
          end
        end
      endcase
      e.corr_extra = ErrCntW'(1 + rnd(2 ** ErrCntW - 1));
      e.multi = 1'b1;
      total = int'(corrected) + int'(e.corr_extra);
      if (second >= 0) total += 1 + int'(e_second.corr_extra);

      // threshold and limit at the total, so this one cycle crosses both
      write('h3c4, 32'hffff_ffff);
      write('h3c0, 32'(p) | 32'h100);
      write(rec_addr(s, 6), 32'(total) << 16);
      write(rec_addr(s, 7), 32'(total) << 16);
      pulses_before = irq_pulses;
      @(negedge clk);
      #0.1;
      set_port(port, e);
      if (second >= 0) set_port(second, e_second);
      @(negedge clk);
      #0.1;
      set_port(port, '0);
      if (second >= 0) set_port(second, '0);
      idle(3);

      // one pulse for the threshold and limit reached together, one before it for an
      // uncorrectable error
      if (irq_pulses - pulses_before != (corrected ? 1 : 2))
        fail($sformatf(
             "%0d interrupt pulses for %0d errors of one cycle at the threshold",
             irq_pulses - pulses_before,
             total
             ));
      read(rec_addr(s, 6), data);
      if (int'(data[15:0]) != total)
        fail($sformatf(
             "source %0d count %0d after one cycle of %0d corrected errors", s, data[15:0], total));
      read(rec_addr(s, 7), data);
      if (int'(data[15:0]) != total)
        fail($sformatf("source %0d bucket level %0d, expected %0d", s, data[15:0], total));
      read(rec_addr(s, 0), data);
      if (data[1:0] != 2'b11 || int'(data[8:4]) != int'(e.kind))
        fail($sformatf("source %0d status %h after several errors in one cycle", s, data));
      read(rec_addr(s, 1), data);
      if (data != ((second >= 0 && second < port) ? e_second.addr[31:0] : e.addr[31:0]))
        fail($sformatf("source %0d address %h", s, data));

      // a single corrected error on a held record adds one and keeps overflow
      write(rec_addr(s, 0), 32'h2);
      e = evt(
          (s == 28) ? ErrSbufEcc : (s == 29) ? ErrFifoEcc : (s % 7 == 4) ? ErrCkptEcc : ErrIoLogEcc,
          p,
          1
      );
      inject(port, e);
      inject(port, '0);
      idle(2);
      read(rec_addr(s, 6), data);
      if (int'(data[15:0]) != total + 1)
        fail($sformatf("source %0d count %0d, expected %0d", s, data[15:0], total + 1));
      read(rec_addr(s, 0), data);
      if (data[1:0] != 2'b11) fail($sformatf("source %0d status %h on a held record", s, data));
    end
    foreach (kinds[k]) if (kinds[k] == 0) fail($sformatf("case %0d of several errors not run", k));
  endtask

  // checkpoint reports of two pairs in one cycle: each record takes its own pair's errors only,
  // with overflow set by that pair's second error
  task automatic test_ckpt_pairs();
    logic [31:0] data;
    int          mixed;
    mixed = 0;
    for (int n = 0; n < 40; n++) begin
      int       p;
      int       q;
      err_evt_t e           [       2];
      int       pairs       [       2];
      int       exp_count   [NumPairs];
      bit       exp_over    [NumPairs];
      bit       exp_valid   [NumPairs];
      int       exp_kind_sev[NumPairs];
      do_reset(2);
      write('h3c4, 32'hffff_ffff);
      p = rnd(NumPairs);
      q = (NumPairs == 1) ? p : (p + 1 + rnd(NumPairs - 1)) % NumPairs;
      pairs = '{p, q};
      for (int k = 0; k < NumPairs; k++) begin
        exp_count[k] = 0;
        exp_over[k]  = 0;
        exp_valid[k] = 0;
      end

      // two rounds, the second on held records
      for (int round = 0; round < 2; round++) begin
        @(negedge clk);
        #0.1;
        for (int i = 0; i < 2; i++) begin
          int extra;
          bit corrected;
          if (i == 1 && q == p) continue;
          corrected = rnd(3) != 0;
          extra = rnd(2);
          e[i] = evt(ErrCkptEcc, pairs[i], corrected);
          e[i].corr_extra = ErrCntW'(extra);
          e[i].multi = extra != 0 || rnd(4) == 0;
          set_port(CkptPort + pairs[i], e[i]);
          exp_over[pairs[i]]  = exp_valid[pairs[i]] || e[i].multi;
          exp_valid[pairs[i]] = 1;
          exp_count[pairs[i]] += int'(corrected) + extra;
          if (extra != 0 && !corrected) mixed++;
        end
        @(negedge clk);
        #0.1;
        ckpt_ecc = '0;
        idle(2);
        for (int k = 0; k < NumPairs; k++) begin
          read(rec_addr(7 * k + 4, 0), data);
          if (data[0] !== exp_valid[k] || data[1] !== exp_over[k])
            fail($sformatf(
                 "checkpoint record of pair %0d: status %h, expected valid %0b overflow %0b",
                 k,
                 data,
                 exp_valid[k],
                 exp_over[k]
                 ));
          read(rec_addr(7 * k + 4, 6), data);
          if (int'(data[15:0]) != exp_count[k])
            fail($sformatf(
                 "checkpoint record of pair %0d: count %0d, expected %0d",
                 k,
                 data[15:0],
                 exp_count[k]
                 ));
        end
      end
    end
    if (mixed == 0) fail("no uncorrectable checkpoint report with a corrected word beside it");
  endtask

  // compare reports: corrected fifo words reach the fifo record whichever report carries them,
  // and an uncorrectable fifo word goes there too
  task automatic test_fifo_shapes();
    logic [31:0] data;
    for (int n = 0; n < 24; n++) begin
      int       p;
      int       extra;
      bit       forced;
      err_evt_t e_mm;
      err_evt_t e_fifo;
      do_reset(2);
      write('h3c4, 32'hffff_ffff);
      p = rnd(NumPairs);
      extra = 1 + rnd(3);
      forced = n % 2;
      if (forced) begin
        // a mismatch leads the compare report, the fifo report carries the uncorrectable word
        e_mm = evt(ErrForced, p, 0);
        e_mm.addr = '0;
        e_mm.multi = 1'b1;
        e_fifo = evt(ErrFifoEcc, p, 0);
        e_fifo.corr_extra = ErrCntW'(extra);
        e_fifo.multi = 1'b1;
      end else begin
        // the uncorrectable word leads the compare report
        e_mm = evt(ErrFifoEcc, p, 0);
        e_mm.corr_extra = ErrCntW'(extra);
        e_mm.multi = 1'b1;
        e_fifo = '0;
      end
      @(negedge clk);
      #0.1;
      mismatch[p] = e_mm;
      cmp_ecc[p]  = e_fifo;
      @(negedge clk);
      #0.1;
      mismatch[p] = '0;
      cmp_ecc[p]  = '0;
      idle(2);
      read(rec_addr(29, 0), data);
      if (data[1:0] != 2'b11 || data[3:2] != 2'(Uncorrected) || data[8:4] != 5'(ErrFifoEcc))
        fail($sformatf("fifo record status %h, forced %0b", data, forced));
      read(rec_addr(29, 6), data);
      if (int'(data[15:0]) != extra)
        fail($sformatf("fifo record count %0d, expected %0d", data[15:0], extra));
      read(rec_addr(7 * p, 6), data);
      if (data[15:0] != '0)
        fail($sformatf("mismatch record of pair %0d counts %0d", p, data[15:0]));
      read(rec_addr(7 * p, 0), data);
      if (data[0] !== forced || (forced && data[8:4] != 5'(ErrForced)))
        fail($sformatf("mismatch record of pair %0d status %h, forced %0b", p, data, forced));
    end
  endtask

  // marker mismatches of epoch control go to the mismatch record of their pair, behind a
  // compare report of the same cycle
  task automatic test_epoch_mismatch();
    logic [31:0] data;
    for (int n = 0; n < 12; n++) begin
      int       p;
      err_evt_t e_epoch;
      err_evt_t e_cmp;
      do_reset(2);
      idle(rnd(20));
      p = rnd(NumPairs);
      e_epoch = evt(ErrMmMarker, p, 0);
      e_epoch.addr = '0;
      e_epoch.syndrome = '0;
      case (n % 3)
        0: e_cmp = '0;
        1: e_cmp = evt(ErrMmData, p, 0);
        default: e_cmp = evt(ErrTimeout, p, 0);
      endcase
      @(negedge clk);
      #0.1;
      epoch_mismatch[p] = e_epoch;
      mismatch[p] = e_cmp;
      @(negedge clk);
      #0.1;
      epoch_mismatch[p] = '0;
      mismatch[p] = '0;
      idle(2);
      read(rec_addr(7 * p, 0), data);
      if (n % 3 == 1) begin
        if (data[1:0] != 2'b11 || data[3:2] != 2'(Uncorrected) || data[8:4] != 5'(ErrMmData))
          fail($sformatf("mismatch record of pair %0d status %h, compare report first", p, data));
        read(rec_addr(7 * p, 1), data);
        if (data != e_cmp.addr[31:0])
          fail($sformatf(
               "mismatch record of pair %0d address %h, expected %h", p, data, e_cmp.addr[31:0]));
      end else begin
        if (data[1:0] != 2'b01 || data[3:2] != 2'(Uncorrected) || data[8:4] != 5'(ErrMmMarker))
          fail($sformatf("mismatch record of pair %0d status %h, marker alone", p, data));
        read(rec_addr(7 * p, 1), data);
        if (data != '0) fail($sformatf("marker mismatch record address %h", data));
      end
      read(rec_addr(7 * p + 1, 0), data);
      if (data[0] !== (n % 3 == 2) || (n % 3 == 2 && data[8:4] != 5'(ErrTimeout)))
        fail($sformatf("timeout record of pair %0d status %h", p, data));
      read(rec_addr(7 * p + 2, 0), data);
      if (data[0] !== 1'b0) fail($sformatf("fence record of pair %0d status %h", p, data));
    end
  endtask

  // manager errors of reads through fwd go to the manager source of their pair
  task automatic test_fwd();
    logic [31:0] data;
    for (int n = 0; n < 24; n++) begin
      int       p;
      int       q;
      int       s;
      int       other;
      err_evt_t e_fwd;
      err_evt_t e_other;
      do_reset(2);
      idle(rnd(40));
      p = rnd(NumPairs);
      q = (NumPairs == 1) ? p : (p + 1 + rnd(NumPairs - 1)) % NumPairs;
      s = 7 * p + 6;
      e_fwd = evt(ErrMgrResp, p, 0);
      other = -1;
      case (n % 4)
        1: begin
          other   = DrainPort;
          e_other = evt(ErrMgrResp, p, 0);
        end
        2: begin
          other   = 6 * p + 5;
          e_other = evt(ErrMgrResp, p, 0);
        end
        3: begin
          other   = DrainPort;
          e_other = evt(ErrMgrResp, q, 0);
        end
        default: ;
      endcase
      @(negedge clk);
      #0.1;
      fwd_err = e_fwd;
      if (other >= 0) set_port(other, e_other);
      @(negedge clk);
      #0.1;
      fwd_err = '0;
      if (other >= 0) set_port(other, '0);
      idle(2);
      for (int r = 0; r < 8; r++) begin
        read(rec_addr(s, r), data);
        if (data !== reg_value(s, r))
          fail($sformatf(
               "fwd error: source %0d register %0d %h, expected %h", s, r, data, reg_value(s, r)));
      end
      read(rec_addr(s, 0), data);
      if (n % 4 == 0 || (n % 4 == 3 && q != p)) begin
        // alone in its record
        if (data[1:0] != 2'b01 || data[8:4] != 5'(ErrMgrResp) || data[3:2] != 2'(Uncorrected))
          fail($sformatf("fwd error alone: status %h", data));
        read(rec_addr(s, 1), data);
        if (data != e_fwd.addr[31:0]) fail($sformatf("fwd error address %h", data));
        read(rec_addr(s, 2), data);
        if (data[7:0] != e_fwd.addr[39:32]) fail($sformatf("fwd error address high %h", data));
      end else begin
        // two errors of the record: the drain or i/o report is kept, overflow is set
        if (data[1:0] != 2'b11)
          fail($sformatf("fwd and port %0d in one cycle: status %h", other, data));
        read(rec_addr(s, 1), data);
        if (data != e_other.addr[31:0])
          fail($sformatf("fwd and port %0d in one cycle: address %h", other, data));
      end
    end
  endtask

  // the high time word is the one latched by the low read
  task automatic test_time();
    logic [31:0] lo;
    logic [31:0] hi;
    do_reset(2);
    idle(50);
    inject(SbufPort, evt(ErrSbufEcc, 0, 1));
    inject(SbufPort, '0);
    idle(2);
    read(rec_addr(28, 4), lo);
    read(rec_addr(28, 5), hi);
    if (lo < 32'd40 || lo > 32'd70 || hi != '0) fail($sformatf("ERR_TIME %h_%h", hi, lo));
  endtask

  // random traffic with random register accesses
  task automatic test_random(int cycles, int ev_rate);
    int end_cycle;
    rate = ev_rate;
    corr_bias = 70;
    traffic = 1;
    end_cycle = cycle + cycles;
    while (cycle < end_cycle) begin
      int          slot;
      int          r;
      int          addr;
      logic [31:0] wdata;
      logic [ 3:0] strb;
      bit          wr;
      slot = (rnd(8) == 0) ? CtrlSlot + rnd(2) : rnd(30);
      r    = rnd(8);
      addr = 'h20 * slot + 4 * r;
      if (rnd(50) == 0) addr += 1 + rnd(3);
      wr    = rnd(3) == 0;
      strb  = (rnd(4) == 0) ? 4'($urandom) : 4'hf;
      wdata = $urandom;
      if (slot == CtrlSlot && r == 1) wdata = {16'(rnd(300)), 16'(rnd(300))};
      if (slot == CtrlSlot && r == 2) wdata = $urandom;
      if (r == 6 && slot < 30) wdata = {16'(rnd(40)), 16'(rnd(40))};
      if (r == 7 && slot < 30) wdata = {8'(rnd(3)), 8'(rnd(20)), 16'(0)};
      // reset under traffic
      if (rnd(4000) == 0) begin
        idle(rnd(3));
        do_reset(1 + rnd(4));
      end else begin
        access (addr, wr, wdata, strb);
        idle(rnd(4));
      end
    end
    traffic = 0;
    idle(4);
  endtask

  // every record against the model
  task automatic read_all();
    logic [31:0] data;
    for (int s = 0; s < 32; s++) begin
      for (int r = 0; r < 8; r++) read('h20 * s + 4 * r, data);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    checks = 0;
    traffic = 0;
    rate = 0;
    corr_bias = 50;
    req = '0;
    main_err = '0;
    chk_err = '0;
    mismatch = '0;
    cmp_ecc = '0;
    epoch_err = '0;
    epoch_mismatch = '0;
    io_err = '0;
    sbuf_ecc = '0;
    ckpt_ecc = '0;
    drain_err = '0;
    fwd_err = '0;
    irq_ecc = '0;
    fatal_in = '0;
    rst_n = 1'b0;
    model_reset();
    idle(3);
    rst_n = 1'b1;

    read_all();
    test_time();
    test_corrected();
    test_same_cycle();
    test_several();
    test_ckpt_pairs();
    test_fifo_shapes();
    test_fwd();
    test_epoch_mismatch();
    test_fatal();
    test_escalation();
    do_reset(2);
    test_random(30000, 40);
    read_all();
    test_random(30000, 8);
    read_all();

    if (fatal_checked < 40) fail("fatal cases not all run");
    if (nmi_rises == 0 || fault_falls == 0 || irq_pulses == 0) fail("escalation never seen");
    $display("tb_ras: %0d checks, %0d answers, %0d interrupts, %0d nmi, %0d fault, %0d errors",
             checks, reads_checked, irq_pulses, nmi_rises, fault_falls, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #(2 * MaxCycles);
    $error("cycle watchdog");
    $finish;
  end

endmodule
