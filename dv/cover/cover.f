+incdir+rtl/include
dv/cover/eb_cover_pair.sv
dv/cover/eb_cover_irq.sv
dv/cover/eb_cover_drain.sv
dv/cover/eb_cover_ras.sv
dv/cover/eb_cover_top.sv
dv/cover/eb_cover_io.sv
