+incdir+rtl/include
rtl/eb_pkg.sv
rtl/lib/eb_ram_pkg.sv
rtl/eb_sbuf_pkg.sv
rtl/lib/eb_find_first.sv
rtl/lib/eb_popcount.sv
rtl/lib/eb_secded_enc.sv
rtl/lib/eb_secded_dec.sv
rtl/lib/eb_fifo.sv
rtl/lib/eb_rr_arb.sv
rtl/lib/eb_rst_sync.sv
rtl/lib/eb_ram_1rw.sv
rtl/lib/eb_ram_1r1w.sv
rtl/eb_capture.sv
rtl/eb_capture_class.sv
rtl/eb_capture_page.sv
rtl/eb_capture_rsp.sv
rtl/eb_capture_track.sv
rtl/eb_capture_queue.sv
rtl/eb_ctrl_in.sv
rtl/eb_capture_aw.sv
rtl/eb_capture_rd.sv
rtl/eb_capture_wreg.sv
rtl/eb_ckpt.sv
rtl/eb_compare.sv
rtl/eb_compare_fifo.sv
rtl/eb_compare_pend.sv
rtl/eb_compare_sig.sv
rtl/eb_compare_ckpt.sv
rtl/eb_csr_pkg.sv
rtl/eb_csr_cfg.sv
rtl/eb_csr_stat.sv
rtl/eb_csr.sv
rtl/eb_drain_wdata.sv
rtl/eb_drain.sv
rtl/eb_drain_dwrr.sv
rtl/eb_drain_fw.sv
rtl/eb_drain_rd.sv
rtl/eb_epoch_marks.sv
rtl/eb_epoch_next.sv
rtl/eb_epoch_retire.sv
rtl/eb_epoch.sv
rtl/eb_fwd_mrd.sv
rtl/eb_fwd_out.sv
rtl/eb_fwd_err.sv
rtl/eb_fwd.sv
rtl/eb_io_alu.sv
rtl/eb_io_hold.sv
rtl/eb_io_log.sv
rtl/eb_io_head.sv
rtl/eb_io.sv
rtl/eb_irq.sv
rtl/eb_irq_pair.sv
rtl/eb_quota.sv
rtl/eb_ras_rec.sv
rtl/eb_ras.sv
rtl/eb_sbuf.sv
rtl/eb_sbuf_ecc.sv
rtl/eb_sbuf_bank.sv
rtl/eb_sbuf_fwd.sv
rtl/eb_sbuf_tag_dec.sv
rtl/eb_sbuf_tags.sv
rtl/eb_sbuf_gather.sv
rtl/eb_sbuf_lines.sv
rtl/eb_sbuf_lookup.sv
rtl/eb_sbuf_lookup_view.sv
rtl/eb_sbuf_lookup_held.sv
rtl/eb_sbuf_lookup_refuse.sv
rtl/eb_sbuf_order.sv
rtl/eb_sbuf_atom.sv
rtl/eb_pair.sv
rtl/eb_top.sv
