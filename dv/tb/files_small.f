+incdir+rtl/include
+incdir+dv/env
+incdir+dv/tb
+define+EB_SMALL
-f rtl/eb_small.f
-f rtl/eb_macros.f
dv/sva/eb_props_sva.sv
dv/env/eb_env_pkg.sv
dv/env/eb_core_model.sv
dv/env/eb_axi_mem.sv
dv/env/eb_apb_driver.sv
dv/tb/tb_top.sv
