+incdir+rtl/include
rtl/eb_pkg.sv
rtl/lib/eb_ram_pkg.sv
rtl/lib/eb_secded_enc.sv
rtl/lib/eb_secded_dec.sv
rtl/lib/eb_ram_1r1w.sv
rtl/lib/eb_fifo.sv
-f rtl/eb_macros.f
rtl/eb_ctrl_in.sv
rtl/eb_compare_fifo.sv
rtl/eb_compare_pend.sv
rtl/eb_compare_sig.sv
rtl/eb_compare_ckpt.sv
rtl/eb_compare.sv
dv/unit/compare/tb_compare.sv
