`include "eb_assert.svh"

module eb_ras
  import eb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // register window
    input  regwin_req_t req_i,
    output regwin_rsp_t rsp_o,
    output regwin_rsp_t rsp_next_o,

    // error events
    input err_evt_t [NumPairs-1:0] main_err_i,
    input err_evt_t [NumPairs-1:0] chk_err_i,
    input err_evt_t [NumPairs-1:0] mismatch_i,
    input err_evt_t [NumPairs-1:0] cmp_ecc_i,
    input err_evt_t [NumPairs-1:0] epoch_err_i,
    input err_evt_t [NumPairs-1:0] epoch_mismatch_i,
    input err_evt_t [NumPairs-1:0] io_err_i,
    input err_evt_t                sbuf_ecc_i,
    input err_evt_t [NumPairs-1:0] ckpt_ecc_i,
    input err_evt_t                drain_err_i,
    input err_evt_t                fwd_err_i,
    input err_evt_t                irq_ecc_i,
    input logic     [NumPairs-1:0] fatal_i,

    // escalation
    output logic  [NumPairs-1:0] nmi_o,
    output logic                 fault_no,
    output logic                 ras_irq_o,
    output pair_t                ras_pair_o
);

  localparam int unsigned PortsPerPair = 6;
  localparam int unsigned SbufPort = PortsPerPair * NumPairs;
  localparam int unsigned CkptPort = SbufPort + 1;
  localparam int unsigned DrainPort = CkptPort + NumPairs;
  localparam int unsigned FwdPort = DrainPort + 1;
  localparam int unsigned IrqPort = DrainPort + 2;
  localparam int unsigned EpochPort = DrainPort + 3;
  localparam int unsigned NumPorts = EpochPort + NumPairs;
  localparam int unsigned EvtCorrW = ErrCntW + 1;
  localparam int unsigned CorrW = $clog2(NumPorts * (2 ** ErrCntW) + 1);
  localparam int unsigned DelayW = 16;
  localparam int unsigned RegIdxW = 3;
  localparam int unsigned CtrlSlot = RasNumSrc;
  localparam int unsigned AckW = 4;
  localparam int unsigned IrqEnBit = 8;
  localparam int unsigned FaultBit = 8;
  localparam logic [DelayW-1:0] DefaultDelay = 16'd256;

  typedef logic [NumPorts-1:0] port_vec_t;
  typedef logic [RasNumSrc-1:0] src_vec_t;
  typedef logic [ApbDataW-1:0] word_t;
  typedef logic [DelayW-1:0] delay_t;
  typedef logic [CorrW-1:0] corr_t;

  // window registers of the unit
  typedef enum logic [RegIdxW-1:0] {
    CtrlRas    = 3'd0,
    CtrlEscal  = 3'd1,
    CtrlAck    = 3'd2,
    CtrlStatus = 3'd3
  } ctrl_reg_e;

  // cycle counter, the stamp is the count of the cycle an event arrives; the high half steps
  // on a flag set the cycle before the low half is all ones, so that no carry runs through
  // all 64 bits
  localparam int unsigned HalfW = RasStampW / 2;

  logic [    HalfW-1:0] cycle_lo_q;
  logic [    HalfW-1:0] cycle_hi_q;
  logic                 lo_full_q;
  logic [RasStampW-1:0] stamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_lo_q <= '0;
      cycle_hi_q <= '0;
      lo_full_q  <= 1'b0;
      stamp_q    <= '0;
    end else begin
      cycle_lo_q <= cycle_lo_q + 1'b1;
      cycle_hi_q <= cycle_hi_q + HalfW'(lo_full_q);
      lo_full_q  <= cycle_lo_q == {{(HalfW - 1) {1'b1}}, 1'b0};
      stamp_q    <= {cycle_hi_q, cycle_lo_q};
    end
  end

  // routing of every port to its source, severity and pair
  port_vec_t                              ev_valid;
  port_vec_t                              ev_multi;
  ras_evt_t  [NumPorts-1:0]               ev;
  src_vec_t  [NumPorts-1:0]               ev_src;
  logic      [NumPorts-1:0][NumPairs-1:0] ev_pair;
  logic      [NumPorts-1:0][EvtCorrW-1:0] ev_corr;

  function automatic src_vec_t src_hot(int unsigned src);
    src_vec_t hot;
    for (int s = 0; s < RasNumSrc; s++) begin
      hot[s] = src == s;
    end
    return hot;
  endfunction

  function automatic logic [NumPairs-1:0] pair_hot(pair_t pair);
    logic [NumPairs-1:0] hot;
    for (int p = 0; p < NumPairs; p++) begin
      hot[p] = pair == pair_t'(p);
    end
    return hot;
  endfunction

  // ports in one flat list
  err_evt_t [NumPorts-1:0] raw;

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      raw[PortsPerPair*p]   = main_err_i[p];
      raw[PortsPerPair*p+1] = chk_err_i[p];
      raw[PortsPerPair*p+2] = mismatch_i[p];
      raw[PortsPerPair*p+3] = cmp_ecc_i[p];
      raw[PortsPerPair*p+4] = epoch_err_i[p];
      raw[PortsPerPair*p+5] = io_err_i[p];
    end
    raw[SbufPort] = sbuf_ecc_i;
    for (int p = 0; p < NumPairs; p++) begin
      raw[CkptPort+p] = ckpt_ecc_i[p];
    end
    raw[DrainPort] = drain_err_i;
    raw[FwdPort]   = fwd_err_i;
    raw[IrqPort]   = irq_ecc_i;
    for (int p = 0; p < NumPairs; p++) begin
      raw[EpochPort+p] = epoch_mismatch_i[p];
    end
  end

  always_comb begin
    ev_src  = '0;
    ev_pair = '0;
    for (int i = 0; i < NumPorts; i++) begin
      ev_valid[i]    = raw[i].valid;
      ev[i].kind     = raw[i].kind;
      ev[i].sev      = SevUncorrected;
      ev[i].addr     = raw[i].addr;
      ev[i].syndrome = raw[i].syndrome;
    end

    for (int p = 0; p < NumPairs; p++) begin
      int unsigned base;
      int unsigned src;
      base = PortsPerPair * p;
      src = RasSrcPerPair * p;

      // access refusals of both cores
      ev_src[base] = src_hot(src + RasSrcFirewall);
      ev_src[base+1] = src_hot(src + RasSrcFirewall);

      // compare failures, an uncorrectable fifo word included
      if (raw[base+2].kind == ErrTimeout) begin
        ev_src[base+2] = src_hot(src + RasSrcTimeout);
      end else if (raw[base+2].kind == ErrFifoEcc) begin
        ev_src[base+2] = src_hot(RasSrcFifo);
      end else begin
        ev_src[base+2] = src_hot(src + RasSrcMismatch);
      end

      // corrected fifo words
      ev[base+3].kind = ErrFifoEcc;
      ev[base+3].sev  = raw[base+3].corrected ? SevCorrected : SevUncorrected;
      ev_src[base+3]  = src_hot(RasSrcFifo);

      // fences
      ev[base+4].sev  = SevFatal;
      ev_src[base+4]  = src_hot(src + RasSrcFence);

      // i/o log words and device access responses
      if (raw[base+5].kind == ErrIoLogEcc) begin
        ev[base+5].sev = raw[base+5].corrected ? SevCorrected : SevFatal;
        ev_src[base+5] = src_hot(src + RasSrcIoLog);
      end else begin
        ev_src[base+5] = src_hot(src + RasSrcMgr);
      end

      for (int i = 0; i < PortsPerPair; i++) begin
        ev_pair[base+i] = pair_hot(pair_t'(p));
      end
    end

    // store buffer words, uncorrectable in a committed line is fatal for its owner
    ev[SbufPort].kind = ErrSbufEcc;
    if (sbuf_ecc_i.corrected) begin
      ev[SbufPort].sev = SevCorrected;
    end else if (sbuf_ecc_i.kind == ErrSbufEcc) begin
      ev[SbufPort].sev = SevFatal;
    end
    ev_src[SbufPort]  = src_hot(RasSrcSbuf);
    ev_pair[SbufPort] = pair_hot(sbuf_ecc_i.pair);

    // checkpoint words, one port per pair
    for (int p = 0; p < NumPairs; p++) begin
      ev[CkptPort+p].kind = ErrCkptEcc;
      ev[CkptPort+p].sev  = ckpt_ecc_i[p].corrected ? SevCorrected : SevFatal;
      ev_src[CkptPort+p]  = src_hot(RasSrcPerPair * p + RasSrcCkpt);
      ev_pair[CkptPort+p] = pair_hot(pair_t'(p));
    end

    // drain responses and the firewall at issue, manager errors of reads
    ev_pair[DrainPort] = pair_hot(drain_err_i.pair);
    ev_pair[FwdPort] = pair_hot(fwd_err_i.pair);

    // interrupt log words
    ev[IrqPort].sev = irq_ecc_i.corrected ? SevCorrected : SevFatal;
    ev_pair[IrqPort] = pair_hot(irq_ecc_i.pair);

    for (int p = 0; p < NumPairs; p++) begin
      int unsigned src;
      src = RasSrcPerPair * p;
      if (drain_err_i.pair == pair_t'(p)) begin
        ev_src[DrainPort] =
            src_hot(src + ((drain_err_i.kind == ErrMgrResp) ? RasSrcMgr : RasSrcFirewall));
      end
      if (fwd_err_i.pair == pair_t'(p)) begin
        ev_src[FwdPort] = src_hot(src + RasSrcMgr);
      end
      if (irq_ecc_i.pair == pair_t'(p)) begin
        ev_src[IrqPort] = src_hot(src + RasSrcIoLog);
      end
    end

    // marker and signature mismatches found by epoch control, behind the compare unit's own
    for (int p = 0; p < NumPairs; p++) begin
      ev_src[EpochPort+p]  = src_hot(RasSrcPerPair * p + RasSrcMismatch);
      ev_pair[EpochPort+p] = pair_hot(pair_t'(p));
    end

    // a report stands for more than one error when its unit saw several, and every corrected
    // one among them is counted
    for (int i = 0; i < NumPorts; i++) begin
      ev_multi[i] = raw[i].multi || (raw[i].corr_extra != '0);
      ev_corr[i]  = EvtCorrW'(ev[i].sev == SevCorrected) + EvtCorrW'(raw[i].corr_extra);
    end
  end

  // the checkpoint kind is fixed, drain and fwd errors are never corrected, and per-pair ports
  // carry their own pair
  logic unused_fields;

  always_comb begin
    unused_fields = ^{drain_err_i.corrected, fwd_err_i.corrected};
    for (int p = 0; p < NumPairs; p++) begin
      unused_fields ^= ^{main_err_i[p].pair, main_err_i[p].corrected, chk_err_i[p].pair,
                         chk_err_i[p].corrected, mismatch_i[p].pair, mismatch_i[p].corrected,
                         cmp_ecc_i[p].pair, cmp_ecc_i[p].kind, epoch_err_i[p].pair,
                         epoch_err_i[p].corrected, io_err_i[p].pair, ckpt_ecc_i[p].kind,
                         ckpt_ecc_i[p].pair, epoch_mismatch_i[p].pair,
                         epoch_mismatch_i[p].corrected};
    end
  end

  // per source: the lowest port wins the record, every error of the cycle is counted
  src_vec_t                 src_hit;
  src_vec_t                 src_multi;
  ras_evt_t [RasNumSrc-1:0] src_evt;
  corr_t    [RasNumSrc-1:0] src_corr;

  always_comb begin
    src_hit   = '0;
    src_multi = '0;
    src_evt   = '0;
    src_corr  = '0;
    for (int s = 0; s < RasNumSrc; s++) begin
      for (int i = 0; i < NumPorts; i++) begin
        if (ev_valid[i] && ev_src[i][s]) begin
          if (src_hit[s]) begin
            src_multi[s] = 1'b1;
          end else begin
            src_hit[s] = 1'b1;
            src_evt[s] = ev[i];
          end
          src_multi[s] = src_multi[s] || ev_multi[i];
          src_corr[s]  = src_corr[s] + CorrW'(ev_corr[i]);
        end
      end
    end
  end

  // per pair: errors that escalate
  logic [NumPairs-1:0] uncorr;
  logic [NumPairs-1:0] fatal;

  always_comb begin
    uncorr = '0;
    fatal  = fatal_i;
    for (int i = 0; i < NumPorts; i++) begin
      if (ev_valid[i] && (ev[i].sev != SevCorrected)) begin
        uncorr = uncorr | ev_pair[i];
      end
      if (ev_valid[i] && (ev[i].sev == SevFatal)) begin
        fatal = fatal | ev_pair[i];
      end
    end
    uncorr = uncorr | fatal;
  end

  // events are taken into registers first, detection timing counts from here
  src_vec_t                 hit_q;
  src_vec_t                 multi_q;
  ras_evt_t [RasNumSrc-1:0] evt_q;
  corr_t    [RasNumSrc-1:0] corr_q;
  logic     [ NumPairs-1:0] uncorr_q;
  logic     [ NumPairs-1:0] fatal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q    <= '0;
      multi_q  <= '0;
      evt_q    <= '0;
      corr_q   <= '0;
      uncorr_q <= '0;
      fatal_q  <= '0;
    end else begin
      hit_q    <= src_hit;
      multi_q  <= src_multi;
      corr_q   <= src_corr;
      uncorr_q <= uncorr;
      fatal_q  <= fatal;
      for (int s = 0; s < RasNumSrc; s++) begin
        if (src_hit[s]) begin
          evt_q[s] <= src_evt[s];
        end
      end
    end
  end

  // window requests come in the setup cycle, are checked there and act in the next cycle
  logic     [RasSrcW-1:0] in_slot;
  ras_reg_e               in_reg;
  logic                   in_rec_slot;
  logic                   in_ctrl_slot;
  logic                   in_read_only;
  logic                   in_err;
  src_vec_t               in_sel;

  assign in_slot = req_i.addr[RegWinW-1:RegWinW-RasSrcW];
  assign in_reg = ras_reg_e'(req_i.addr[RegIdxW+1:2]);
  assign in_rec_slot = 32'(in_slot) < RasNumSrc;
  assign in_ctrl_slot = 32'(in_slot) == CtrlSlot;

  // a stored interrupt pair is always valid, so only a written byte can hold a bad one
  always_comb begin
    in_read_only = 1'b0;
    in_err       = 1'b0;
    if (req_i.addr[1:0] != 2'b00) begin
      in_err = 1'b1;
    end else if (in_rec_slot) begin
      in_read_only = ((32'(in_slot) < RasSrcPerPair * NumPairs) || (32'(in_slot) >= RasSrcSbuf))
          && (in_reg inside {RecAddrLo, RecAddrHi, RecSyndrome, RecTimeLo, RecTimeHi});
      in_err = req_i.write && in_read_only;
    end else if (in_ctrl_slot) begin
      unique case (ctrl_reg_e'(in_reg))
        CtrlRas:    in_err = req_i.write && req_i.strb[0] && (32'(req_i.wdata[1:0]) >= NumPairs);
        CtrlEscal:  in_err = 1'b0;
        CtrlAck:    in_err = 1'b0;
        CtrlStatus: in_err = req_i.write;
        default:    in_err = 1'b1;
      endcase
    end else begin
      in_err = 1'b1;
    end
  end

  for (genvar s = 0; s < RasNumSrc; s++) begin : g_in_sel
    assign in_sel[s] = req_i.valid && !in_err && (32'(in_slot) == s);
  end

  // write strobes of the records, one for each written byte
  regwin_req_t                      req_q;
  logic                             win_err;
  src_vec_t                         wr_status_q;
  logic        [RasNumSrc-1:0][3:0] wr_count_q;
  logic        [RasNumSrc-1:0][1:0] wr_bucket_q;
  src_vec_t                         rd_time_lo_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q        <= '0;
      win_err      <= 1'b0;
      wr_status_q  <= '0;
      wr_count_q   <= '0;
      wr_bucket_q  <= '0;
      rd_time_lo_q <= '0;
    end else begin
      req_q.valid <= req_i.valid;
      for (int s = 0; s < RasNumSrc; s++) begin
        wr_status_q[s] <= in_sel[s] && req_i.write && (in_reg == RecStatus) && req_i.strb[0];
        wr_count_q[s] <= (in_sel[s] && req_i.write && (in_reg == RecCount)) ? req_i.strb : '0;
        wr_bucket_q[s] <= (in_sel[s] && req_i.write && (in_reg == RecBucket)) ?
            req_i.strb[3:2] : '0;
        rd_time_lo_q[s] <= in_sel[s] && !req_i.write && (in_reg == RecTimeLo);
      end
      if (req_i.valid) begin
        req_q.write <= req_i.write;
        req_q.addr  <= req_i.addr;
        req_q.wdata <= req_i.wdata;
        req_q.strb  <= req_i.strb;
        win_err     <= in_err;
      end
    end
  end

  // window decode
  logic     [  RasSrcW-1:0] slot;
  ras_reg_e                 reg_idx;
  word_t                    wmask;
  logic                     rec_slot;
  logic                     ctrl_slot;
  logic                     win_write;
  word_t    [RasNumSrc-1:0] rec_rdata;
  src_vec_t                 rec_irq;

  assign slot = req_q.addr[RegWinW-1:RegWinW-RasSrcW];
  assign reg_idx = ras_reg_e'(req_q.addr[RegIdxW+1:2]);
  assign rec_slot = 32'(slot) < RasNumSrc;
  assign ctrl_slot = 32'(slot) == CtrlSlot;

  always_comb begin
    for (int b = 0; b < ApbDataW / 8; b++) begin
      wmask[8*b+:8] = {8{req_q.strb[b]}};
    end
  end

  // control registers
  pair_t                 irq_pair_q;
  logic                  irq_en_q;
  delay_t                nmi_delay_q;
  delay_t                fault_delay_q;
  logic   [NumPairs-1:0] pend_q;
  logic   [NumPairs-1:0] nmi_q;
  delay_t [NumPairs-1:0] esc_cnt_q;
  logic                  fault_q;
  logic                  irq_q;
  word_t                 ctrl_cur;
  word_t                 ctrl_next;
  logic   [NumPairs-1:0] ack;

  always_comb begin
    ctrl_cur = '0;
    unique case (ctrl_reg_e'(reg_idx))
      CtrlRas: begin
        ctrl_cur[PairW-1:0] = irq_pair_q;
        ctrl_cur[IrqEnBit]  = irq_en_q;
      end
      CtrlEscal: begin
        ctrl_cur = {fault_delay_q, nmi_delay_q};
      end
      CtrlStatus: begin
        ctrl_cur[NumPairs-1:0] = nmi_q;
        ctrl_cur[FaultBit]     = fault_q;
      end
      default: begin
        ctrl_cur = '0;
      end
    endcase
  end

  assign ctrl_next = (ctrl_cur & ~wmask) | (req_q.wdata & wmask);

  assign win_write = req_q.valid && req_q.write && !win_err;

  always_comb begin
    ack = '0;
    if (win_write && ctrl_slot && (ctrl_reg_e'(reg_idx) == CtrlAck)) begin
      ack = NumPairs'(req_q.wdata[AckW-1:0] & wmask[AckW-1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_pair_q    <= '0;
      irq_en_q      <= 1'b0;
      nmi_delay_q   <= DefaultDelay;
      fault_delay_q <= DefaultDelay;
    end else if (win_write && ctrl_slot) begin
      if (ctrl_reg_e'(reg_idx) == CtrlRas) begin
        irq_pair_q <= ctrl_next[PairW-1:0];
        irq_en_q   <= ctrl_next[IrqEnBit];
      end else if (ctrl_reg_e'(reg_idx) == CtrlEscal) begin
        nmi_delay_q   <= ctrl_next[DelayW-1:0];
        fault_delay_q <= ctrl_next[ApbDataW-1:DelayW];
      end
    end
  end

  // records
  for (genvar s = 0; s < RasNumSrc; s++) begin : g_src
    if ((s < RasSrcPerPair * NumPairs) || (s >= RasSrcSbuf)) begin : g_rec
      eb_ras_rec #(
          .CorrW(CorrW)
      ) u_rec (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .hit_i(hit_q[s]),
          .multi_i(multi_q[s]),
          .evt_i(evt_q[s]),
          .corr_i(corr_q[s]),
          .stamp_i(stamp_q),
          .wr_status_i(wr_status_q[s]),
          .wr_count_i(wr_count_q[s]),
          .wr_bucket_i(wr_bucket_q[s]),
          .rd_time_lo_i(rd_time_lo_q[s]),
          .reg_i(reg_idx),
          .wdata_i(req_q.wdata),
          .rdata_o(rec_rdata[s]),
          .irq_o(rec_irq[s])
      );
    end else begin : g_absent
      logic unused_src;

      assign unused_src   = ^{hit_q[s], multi_q[s], evt_q[s], corr_q[s], wr_status_q[s],
                              wr_count_q[s], wr_bucket_q[s], rd_time_lo_q[s]};
      assign rec_rdata[s] = '0;
      assign rec_irq[s] = 1'b0;
    end
  end

  // escalation, per pair: interrupt, then nmi after nmi_delay, then fault after fault_delay
  logic   [NumPairs-1:0] pend_d;
  logic   [NumPairs-1:0] nmi_d;
  delay_t [NumPairs-1:0] esc_cnt_d;
  logic                  fault_d;

  always_comb begin
    pend_d    = pend_q;
    nmi_d     = nmi_q;
    esc_cnt_d = esc_cnt_q;
    fault_d   = fault_q;
    for (int p = 0; p < NumPairs; p++) begin
      logic [DelayW:0] step;
      step = {1'b0, esc_cnt_q[p]} + 1'b1;
      if (ack[p]) begin
        pend_d[p]    = 1'b0;
        nmi_d[p]     = 1'b0;
        esc_cnt_d[p] = '0;
      end else if (nmi_q[p]) begin
        if (!fault_q) begin
          esc_cnt_d[p] = step[DelayW-1:0];
          if (step >= {1'b0, fault_delay_q}) begin
            fault_d = 1'b1;
          end
        end
      end else if (pend_q[p]) begin
        esc_cnt_d[p] = step[DelayW-1:0];
        if (step >= {1'b0, nmi_delay_q}) begin
          nmi_d[p]     = 1'b1;
          esc_cnt_d[p] = '0;
          if (fault_delay_q == '0) begin
            fault_d = 1'b1;
          end
        end
      end

      // a new error after the acknowledge starts again
      if (uncorr_q[p] && !pend_d[p]) begin
        pend_d[p]    = 1'b1;
        esc_cnt_d[p] = '0;
        if (nmi_delay_q == '0) begin
          nmi_d[p] = 1'b1;
          if (fault_delay_q == '0) begin
            fault_d = 1'b1;
          end
        end
      end

      // fatal errors skip both delays
      if (fatal_q[p]) begin
        pend_d[p] = 1'b1;
        nmi_d[p]  = 1'b1;
        fault_d   = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q    <= '0;
      nmi_q     <= '0;
      esc_cnt_q <= '0;
      fault_q   <= 1'b0;
      irq_q     <= 1'b0;
    end else begin
      pend_q    <= pend_d;
      nmi_q     <= nmi_d;
      esc_cnt_q <= esc_cnt_d;
      fault_q   <= fault_d;
      irq_q     <= irq_en_q && ((uncorr_q != '0) || (rec_irq != '0));
    end
  end

  assign nmi_o      = nmi_q;
  assign fault_no   = !fault_q;
  assign ras_irq_o  = irq_q;
  assign ras_pair_o = irq_pair_q;

  // window answer, registered for the wait state
  regwin_rsp_t rsp_q;
  word_t       rec_word;

  always_comb begin
    rec_word = '0;
    for (int s = 0; s < RasNumSrc; s++) begin
      if (32'(slot) == s) begin
        rec_word = rec_rdata[s];
      end
    end
  end

  regwin_rsp_t rsp_d;

  always_comb begin
    rsp_d = rsp_q;
    if (req_q.valid) begin
      rsp_d.err   = win_err;
      rsp_d.rdata = '0;
      if (!req_q.write && !win_err) begin
        rsp_d.rdata = rec_slot ? rec_word : ctrl_cur;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
    end
  end

  assign rsp_o = rsp_q;
  assign rsp_next_o = rsp_d;

  `EB_ASSERT(FaultSticky, fault_q |=> fault_q)
  `EB_ASSERT(LowFullFlag, lo_full_q == (cycle_lo_q == '1))
  `EB_ASSERT(NmiPending, nmi_q != '0 |-> (nmi_q & ~pend_q) == '0)
  `EB_ASSERT(IrqPulseEnabled, irq_q |-> $past(irq_en_q))
  `EB_ASSERT(FatalNmiNext, fatal_q != '0 |=> (nmi_q & $past(fatal_q)) == $past(fatal_q) && fault_q)
  `EB_ASSERT_KNOWN(NmiKnown, nmi_o)
  `EB_ASSERT_KNOWN(FaultKnown, fault_no)
  `EB_ASSERT_KNOWN(IrqKnown, ras_irq_o)
  `EB_ASSERT_KNOWN(RspKnown, rsp_o.err)

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair_chk
    `EB_ASSERT(
        CountBelowDelay,
        pend_q[p] && !nmi_q[p] |-> esc_cnt_q[p] < nmi_delay_q || $past(nmi_delay_q) != nmi_delay_q)
  end

  for (genvar i = 0; i < NumPorts; i++) begin : g_port_chk
    `EB_ASSERT(OneSource, $onehot0(ev_src[i]))
    `EB_ASSERT(RoutedWhenValid,
               ev_valid[i] |-> $onehot(ev_src[i]) || ((i >= DrainPort) && (i < EpochPort)))
  end

endmodule
