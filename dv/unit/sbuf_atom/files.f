+incdir+rtl/include
rtl/eb_pkg.sv
rtl/eb_sbuf_pkg.sv
rtl/eb_sbuf_atom.sv
dv/unit/sbuf_atom/tb_sbuf_atom.sv
