+incdir+rtl/include
rtl/eb_pkg.sv
rtl/lib/eb_fifo.sv
rtl/lib/eb_find_first.sv
rtl/lib/eb_popcount.sv
rtl/eb_drain_fw.sv
rtl/eb_drain_dwrr.sv
rtl/eb_drain_rd.sv
rtl/eb_drain_wdata.sv
rtl/eb_drain.sv
dv/unit/drain/tb_drain.sv
