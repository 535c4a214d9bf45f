+incdir+rtl/include
rtl/eb_pkg.sv
rtl/eb_ctrl_in.sv
rtl/eb_epoch_marks.sv
rtl/eb_epoch_next.sv
rtl/eb_epoch_retire.sv
rtl/eb_epoch.sv
dv/unit/epoch/tb_epoch.sv
