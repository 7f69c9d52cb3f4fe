[tasks]
bounded
reach_dispatch
reach_taken

[options]
mode bmc
aigsmt none
bounded: depth 46
reach_dispatch: depth 46
reach_taken: depth 46
reach_dispatch: expect fail
reach_taken: expect fail

[engines]
abc bmc3

[script]
bounded: read_slang -DFORMAL -GREACH=0 ccd_reset_sync.sv ccd_pkg.sv ccd_sched_pkg.sv ccd_tenant_pkg.sv ccd_tag_inc.sv ccd_tag_rebase.sv ccd_tenant_select.sv ccd_tenant_grant.sv ccd_tenant_budget.sv ccd_tenant_tags.sv ccd_tenant_accounts.sv ccd_tenant_sched.sv ccd_tenant_sched_sva.sv ccd_formal_wheel.sv ccd_tenant_sched_formal.sv --top ccd_tenant_sched_formal
reach_dispatch: read_slang -DFORMAL -GREACH=1 ccd_reset_sync.sv ccd_pkg.sv ccd_sched_pkg.sv ccd_tenant_pkg.sv ccd_tag_inc.sv ccd_tag_rebase.sv ccd_tenant_select.sv ccd_tenant_grant.sv ccd_tenant_budget.sv ccd_tenant_tags.sv ccd_tenant_accounts.sv ccd_tenant_sched.sv ccd_tenant_sched_sva.sv ccd_formal_wheel.sv ccd_tenant_sched_formal.sv --top ccd_tenant_sched_formal
reach_taken: read_slang -DFORMAL -GREACH=2 ccd_reset_sync.sv ccd_pkg.sv ccd_sched_pkg.sv ccd_tenant_pkg.sv ccd_tag_inc.sv ccd_tag_rebase.sv ccd_tenant_select.sv ccd_tenant_grant.sv ccd_tenant_budget.sv ccd_tenant_tags.sv ccd_tenant_accounts.sv ccd_tenant_sched.sv ccd_tenant_sched_sva.sv ccd_formal_wheel.sv ccd_tenant_sched_formal.sv --top ccd_tenant_sched_formal
prep -top ccd_tenant_sched_formal
# The winner selection and the tags answer freely, under the selection rule
# that the harness assumes
cutpoint ccd_tenant_sched_formal/u_dut.selected_s3 ccd_tenant_sched_formal/u_dut.winner_valid_s3 ccd_tenant_sched_formal/u_dut.winner_index_s3 ccd_tenant_sched_formal/u_dut.from_min_s3 ccd_tenant_sched_formal/u_dut.vtime_step_s3 ccd_tenant_sched_formal/u_dut.weight_total_s3 ccd_tenant_sched_formal/u_dut.tenant_start ccd_tenant_sched_formal/u_dut.grain_inc ccd_tenant_sched_formal/u_dut.vtime ccd_tenant_sched_formal/u_dut.start_write_s7 ccd_tenant_sched_formal/u_dut.start_read_s7

[files]
rtl/common/ccd_reset_sync.sv
build/formal/sizes/tenant_sched/ccd_pkg.sv
rtl/sched/ccd_sched_pkg.sv
rtl/sched/ccd_tenant_pkg.sv
rtl/sched/ccd_tag_inc.sv
rtl/sched/ccd_tag_rebase.sv
rtl/sched/ccd_tenant_select.sv
rtl/sched/ccd_tenant_grant.sv
rtl/sched/ccd_tenant_budget.sv
rtl/sched/ccd_tenant_tags.sv
rtl/sched/ccd_tenant_accounts.sv
rtl/sched/ccd_tenant_sched.sv
rtl/sva/ccd_tenant_sched_sva.sv
dv/formal/ccd_formal_wheel.sv
dv/formal/ccd_tenant_sched_formal.sv
