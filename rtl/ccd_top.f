// Changchun-DBA top level
-f rtl/ccd_common.f
rtl/ccd_pkg.sv
rtl/host/ccd_regs_events.sv
rtl/host/ccd_regs.sv
rtl/host/ccd_cfg_small.sv
rtl/host/ccd_cfg_large.sv
rtl/host/ccd_cfg_admission.sv
rtl/host/ccd_cfg_bank.sv
rtl/host/ccd_stats.sv
rtl/pass/ccd_pass_pkg.sv
rtl/pass/ccd_ingest_update.sv
rtl/pass/ccd_ingest_promote.sv
rtl/pass/ccd_ingest_demand.sv
rtl/pass/ccd_report_ingest.sv
rtl/pass/ccd_sla_region.sv
rtl/pass/ccd_sla_buckets.sv
rtl/pass/ccd_sla_engine.sv
rtl/calendar/ccd_calendar_pkg.sv
rtl/calendar/ccd_calendar_bank.sv
rtl/calendar/ccd_calendar_memory.sv
rtl/calendar/ccd_calendar_state.sv
rtl/calendar/ccd_calendar_issue.sv
rtl/calendar/ccd_calendar_plan.sv
rtl/calendar/ccd_calendar_link.sv
rtl/calendar/ccd_calendar.sv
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
rtl/backend/ccd_frame_seq.sv
rtl/backend/ccd_hint_store.sv
rtl/backend/ccd_placer_capacity.sv
rtl/backend/ccd_placer.sv
rtl/backend/ccd_cfg_read_share.sv
rtl/backend/ccd_grant_table.sv
rtl/backend/ccd_packer.sv
rtl/backend/ccd_map_writer.sv
rtl/ccd_top.sv
