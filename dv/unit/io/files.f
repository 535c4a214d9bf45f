+incdir+rtl/include
rtl/eb_pkg.sv
rtl/lib/eb_ram_pkg.sv
rtl/lib/eb_fifo.sv
rtl/lib/eb_popcount.sv
rtl/lib/eb_secded_enc.sv
rtl/lib/eb_secded_dec.sv
rtl/lib/eb_ram_1r1w.sv
rtl/eb_capture_class.sv
rtl/eb_io_alu.sv
rtl/eb_io_hold.sv
rtl/eb_io_log.sv
rtl/eb_io_head.sv
rtl/eb_io.sv
dv/unit/io/tb_io.sv
