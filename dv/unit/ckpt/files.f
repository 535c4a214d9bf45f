+incdir+rtl/include
rtl/eb_pkg.sv
rtl/lib/eb_ram_pkg.sv
rtl/lib/eb_secded_enc.sv
rtl/lib/eb_secded_dec.sv
rtl/lib/eb_ram_1rw.sv
-f rtl/eb_macros.f
rtl/eb_ctrl_in.sv
rtl/eb_ckpt.sv
dv/unit/ckpt/tb_ckpt.sv
