`include "eb_assert.svh"

// error sources and kinds as the reports reach the ras unit
module eb_cover_ras
  import eb_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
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
    input logic     [NumPairs-1:0] nmi_i,
    input logic                    fault_no_i,
    input logic                    ras_irq_i
);

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    logic core_decode;
    logic core_firewall;
    logic core_burst;

    assign core_decode = (main_err_i[p].valid && (main_err_i[p].kind == ErrDecode))
        || (chk_err_i[p].valid && (chk_err_i[p].kind == ErrDecode));
    assign core_firewall = (main_err_i[p].valid && (main_err_i[p].kind == ErrFirewall))
        || (chk_err_i[p].valid && (chk_err_i[p].kind == ErrFirewall));
    assign core_burst = (main_err_i[p].valid && (main_err_i[p].kind == ErrBurst))
        || (chk_err_i[p].valid && (chk_err_i[p].kind == ErrBurst));

    // core port refusals
    `EB_COVER(ErrDecodeCore_C, core_decode)
    `EB_COVER(ErrFirewallCore_C, core_firewall)
    `EB_COVER(ErrBurstCore_C, core_burst)

    // compare
    `EB_COVER(ErrMmAddr_C, mismatch_i[p].valid && (mismatch_i[p].kind == ErrMmAddr))
    `EB_COVER(ErrMmData_C, mismatch_i[p].valid && (mismatch_i[p].kind == ErrMmData))
    `EB_COVER(ErrMmStrb_C, mismatch_i[p].valid && (mismatch_i[p].kind == ErrMmStrb))
    `EB_COVER(ErrMmAttr_C, mismatch_i[p].valid && (mismatch_i[p].kind == ErrMmAttr))
    `EB_COVER(ErrMmEpoch_C, mismatch_i[p].valid && (mismatch_i[p].kind == ErrMmEpoch))
    `EB_COVER(ErrMmRead_C, mismatch_i[p].valid && (mismatch_i[p].kind == ErrMmRead))
    `EB_COVER(ErrMmSig_C,
              (mismatch_i[p].valid && (mismatch_i[p].kind == ErrMmSig))
              || (epoch_mismatch_i[p].valid && (epoch_mismatch_i[p].kind == ErrMmSig)))
    `EB_COVER(ErrMmMarker_C,
              (mismatch_i[p].valid && (mismatch_i[p].kind == ErrMmMarker))
              || (epoch_mismatch_i[p].valid && (epoch_mismatch_i[p].kind == ErrMmMarker)))
    `EB_COVER(ErrTimeout_C, mismatch_i[p].valid && (mismatch_i[p].kind == ErrTimeout))
    `EB_COVER(ErrForced_C, mismatch_i[p].valid && (mismatch_i[p].kind == ErrForced))
    `EB_COVER(ErrFifoEccUncorrected_C, mismatch_i[p].valid && (mismatch_i[p].kind == ErrFifoEcc))
    `EB_COVER(ErrFifoEccCorrected_C, cmp_ecc_i[p].valid && cmp_ecc_i[p].corrected)

    // fences
    `EB_COVER(ErrFence_C, epoch_err_i[p].valid && (epoch_err_i[p].kind == ErrFence))
    `EB_COVER(ErrHaltTimeout_C, epoch_err_i[p].valid && (epoch_err_i[p].kind == ErrHaltTimeout))

    // i/o log and device reads
    `EB_COVER(ErrIoLogEccCorrected_C,
              io_err_i[p].valid && (io_err_i[p].kind == ErrIoLogEcc) && io_err_i[p].corrected)
    `EB_COVER(ErrIoLogEccFatal_C,
              io_err_i[p].valid && (io_err_i[p].kind == ErrIoLogEcc) && !io_err_i[p].corrected)
    `EB_COVER(ErrMgrRespDeviceRead_C, io_err_i[p].valid && (io_err_i[p].kind == ErrMgrResp))

    // escalation outputs
    `EB_COVER(Nmi_C, nmi_i[p])
  end

  // store buffer words: corrected, uncorrectable in an open line, uncorrectable when committed
  `EB_COVER(ErrSbufEccCorrected_C, sbuf_ecc_i.valid && sbuf_ecc_i.corrected)
  `EB_COVER(ErrSbufEccOpen_C,
            sbuf_ecc_i.valid && !sbuf_ecc_i.corrected && (sbuf_ecc_i.kind != ErrSbufEcc))
  `EB_COVER(ErrSbufEccCommitted_C,
            sbuf_ecc_i.valid && !sbuf_ecc_i.corrected && (sbuf_ecc_i.kind == ErrSbufEcc))

  // checkpoint words
  logic ckpt_corrected;
  logic ckpt_fatal;

  always_comb begin
    ckpt_corrected = 1'b0;
    ckpt_fatal = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      ckpt_corrected |= ckpt_ecc_i[p].valid && ckpt_ecc_i[p].corrected;
      ckpt_fatal |= ckpt_ecc_i[p].valid && !ckpt_ecc_i[p].corrected;
    end
  end

  `EB_COVER(ErrCkptEccCorrected_C, ckpt_corrected)
  `EB_COVER(ErrCkptEccFatal_C, ckpt_fatal)

  // manager port and the firewall at drain
  `EB_COVER(ErrMgrRespLine_C, drain_err_i.valid && (drain_err_i.kind == ErrMgrResp))
  `EB_COVER(ErrFirewallDrain_C, drain_err_i.valid && (drain_err_i.kind == ErrFirewall))
  `EB_COVER(ErrMgrRespFwd_C, fwd_err_i.valid && (fwd_err_i.kind == ErrMgrResp))

  // interrupt log words
  `EB_COVER(ErrIrqLogEccCorrected_C, irq_ecc_i.valid && irq_ecc_i.corrected)
  `EB_COVER(ErrIrqLogEccFatal_C, irq_ecc_i.valid && !irq_ecc_i.corrected)

  `EB_COVER(RasIrq_C, ras_irq_i)
  `EB_COVER(FaultN_C, !fault_no_i)

endmodule

bind eb_ras eb_cover_ras u_cover_ras (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .main_err_i      (main_err_i),
    .chk_err_i       (chk_err_i),
    .mismatch_i      (mismatch_i),
    .cmp_ecc_i       (cmp_ecc_i),
    .epoch_err_i     (epoch_err_i),
    .epoch_mismatch_i(epoch_mismatch_i),
    .io_err_i        (io_err_i),
    .sbuf_ecc_i      (sbuf_ecc_i),
    .ckpt_ecc_i      (ckpt_ecc_i),
    .drain_err_i     (drain_err_i),
    .fwd_err_i       (fwd_err_i),
    .irq_ecc_i       (irq_ecc_i),
    .nmi_i           (nmi_o),
    .fault_no_i      (fault_no),
    .ras_irq_i       (ras_irq_o)
);
