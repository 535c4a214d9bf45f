+incdir+rtl/include
rtl/eb_pkg.sv
rtl/lib/eb_ram_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/lib/eb_ram_1r1w.sv
rtl/lib/eb_fifo.sv
rtl/lib/eb_find_first.sv
rtl/lib/eb_popcount.sv
rtl/lib/eb_rr_arb.sv
rtl/eb_fwd_mrd.sv
rtl/eb_fwd_out.sv
rtl/eb_fwd_err.sv
rtl/eb_fwd.sv
dv/unit/fwd/tb_fwd.sv
