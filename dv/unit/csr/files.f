+incdir+rtl/include
rtl/eb_pkg.sv
rtl/eb_csr.sv
dv/unit/csr/tb_csr.sv
