+incdir+rtl/include
dv/cover/eb_cover_io.sv
