+incdir+rtl/include
rtl/eb_pkg.sv
rtl/lib/eb_secded_enc.sv
rtl/lib/eb_secded_dec.sv
rtl/lib/eb_find_first.sv
rtl/eb_ctrl_in.sv
rtl/eb_epoch_marks.sv
rtl/eb_epoch_next.sv
rtl/eb_epoch_retire.sv
rtl/eb_epoch.sv
rtl/eb_irq_pair.sv
rtl/eb_irq.sv
dv/unit/irq/tb_irq.sv
