+incdir+rtl/include
rtl/eb_pkg.sv
rtl/eb_quota.sv
dv/unit/quota/tb_quota.sv
