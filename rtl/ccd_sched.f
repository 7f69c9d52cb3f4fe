// Two-level scheduler
rtl/ccd_pkg.sv
-f rtl/ccd_common.f
rtl/sched/ccd_sched_pkg.sv
rtl/sched/ccd_tag_inc.sv
rtl/sched/ccd_tag_rebase.sv
rtl/sched/ccd_tcont_sched.sv
rtl/sched/ccd_tenant_select.sv
rtl/sched/ccd_tenant_sched.sv
