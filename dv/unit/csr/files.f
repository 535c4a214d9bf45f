+incdir+rtl/include
rtl/eb_pkg.sv
rtl/eb_csr_pkg.sv
rtl/eb_csr_cfg.sv
rtl/eb_csr_stat.sv
rtl/eb_csr.sv
dv/unit/csr/tb_csr.sv
