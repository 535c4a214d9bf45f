+incdir+rtl/include
rtl/eb_pkg.sv
rtl/eb_ras_rec.sv
rtl/eb_ras.sv
dv/unit/ras/tb_ras.sv
