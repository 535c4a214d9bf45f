+incdir+rtl/include
rtl/eb_pkg.sv
rtl/lib/eb_fifo.sv
rtl/eb_capture_class.sv
rtl/eb_capture_page.sv
rtl/eb_capture_rsp.sv
rtl/eb_capture_track.sv
rtl/eb_capture_queue.sv
rtl/eb_capture_aw.sv
rtl/eb_capture_rd.sv
rtl/eb_capture_wreg.sv
rtl/eb_capture.sv
dv/unit/capture/tb_capture_env.sv
dv/unit/capture/tb_capture.sv
