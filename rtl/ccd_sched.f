// Two-level scheduler
rtl/ccd_pkg.sv
-f rtl/ccd_common.f
rtl/sched/ccd_sched_pkg.sv
rtl/sched/ccd_tcont_pkg.sv
rtl/sched/ccd_tag_inc.sv
rtl/sched/ccd_tag_rebase.sv
rtl/sched/ccd_tcont_inject.sv
rtl/sched/ccd_tcont_phase_end.sv
rtl/sched/ccd_tcont_bank.sv
rtl/sched/ccd_tcont_cal_queue.sv
rtl/sched/ccd_tcont_decide.sv
rtl/sched/ccd_tcont_pipe.sv
rtl/sched/ccd_tcont_state.sv
rtl/sched/ccd_tcont_sched.sv
rtl/sched/ccd_tenant_pkg.sv
rtl/sched/ccd_tenant_select.sv
rtl/sched/ccd_tenant_grant.sv
rtl/sched/ccd_tenant_budget.sv
rtl/sched/ccd_tenant_tags.sv
rtl/sched/ccd_tenant_accounts.sv
rtl/sched/ccd_tenant_sched.sv
