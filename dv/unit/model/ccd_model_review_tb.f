// Review cases on the reference model alone
dv/model/ccd_model_waivers.vlt
dv/tb/ccd_tb_waivers.vlt
+incdir+dv/model
+incdir+dv/tb
rtl/ccd_pkg.sv
dv/model/ccd_gps_pkg.sv
dv/model/ccd_model_pkg.sv
dv/tb/ccd_tb_pkg.sv
dv/tb/ccd_tb_plan_pkg.sv
dv/bfm/ccd_regs_dpi.c
dv/unit/model/ccd_model_review_tb.sv
