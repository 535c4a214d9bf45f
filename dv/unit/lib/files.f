+incdir+rtl/include
rtl/eb_pkg.sv
rtl/lib/eb_ram_pkg.sv
rtl/lib/eb_find_first.sv
rtl/lib/eb_popcount.sv
rtl/lib/eb_secded_enc.sv
rtl/lib/eb_secded_dec.sv
rtl/lib/eb_fifo.sv
rtl/lib/eb_rr_arb.sv
rtl/lib/eb_rst_sync.sv
rtl/lib/eb_ram_1rw.sv
rtl/lib/eb_ram_1r1w.sv
-f rtl/eb_macros.f
dv/unit/lib/tb_lib_ram_1rw.sv
dv/unit/lib/tb_lib_ram_1r1w.sv
dv/unit/lib/tb_lib_fifo.sv
dv/unit/lib/tb_lib_vec.sv
dv/unit/lib/tb_lib.sv
