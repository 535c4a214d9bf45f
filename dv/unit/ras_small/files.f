+incdir+rtl/include
+define+EB_SMALL
rtl/eb_pkg.sv
rtl/eb_ras_rec.sv
rtl/eb_ras.sv
dv/unit/ras/tb_ras.sv
dv/unit/ras_small/tb_ras_small.sv
