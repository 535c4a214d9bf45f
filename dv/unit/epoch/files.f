+incdir+rtl/include
rtl/eb_pkg.sv
rtl/eb_epoch.sv
dv/unit/epoch/tb_epoch.sv
