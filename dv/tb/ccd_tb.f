// Top-level testbench of ccd_top
dv/model/ccd_model_waivers.vlt
dv/tb/ccd_tb_waivers.vlt
-f rtl/ccd_macros_sim.f
-f rtl/ccd_top.f
-f rtl/ccd_top_sva.f
+incdir+dv/model
+incdir+dv/tb
dv/model/ccd_gps_pkg.sv
dv/model/ccd_model_pkg.sv
dv/tb/ccd_tb_pkg.sv
dv/tb/ccd_tb_plan_pkg.sv
dv/bfm/ccd_axil_if.sv
dv/bfm/ccd_host_pkg.sv
dv/bfm/ccd_regs_dpi.c
dv/bfm/ccd_host_bfm.sv
dv/bfm/ccd_framer_bfm.sv
dv/bfm/ccd_hint_bfm.sv
dv/bfm/ccd_map_checker.sv
-f dv/coverage/ccd_cover.f
dv/tb/ccd_tb_tests.sv
dv/tb/ccd_tb_top.sv
