// Surplus phase testbench of the two scheduler levels
-f rtl/ccd_macros_sim.f
-f rtl/ccd_sched.f
-f rtl/ccd_common_sva.f
-f rtl/ccd_sched_sva.f
dv/unit/tenant_sched/ccd_sched_model_pkg.sv
dv/unit/tenant_sched/ccd_tenant_sched_tb.sv
