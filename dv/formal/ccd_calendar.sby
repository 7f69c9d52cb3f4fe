[tasks]
bounded
reach_select
reach_remove
reach_empty
reach_move
reach_retenant
reach_check_due
reach_check_pop
reach_aside
reach_chain_empty
reach_late_filed
reach_late_head
reach_late_keep
reach_late_prepend

[options]
mode bmc
aigsmt none
bounded: depth 30
reach_select: depth 30
reach_remove: depth 30
reach_empty: depth 30
reach_move: depth 30
reach_retenant: depth 30
reach_check_due: depth 30
reach_check_pop: depth 30
reach_aside: depth 30
reach_chain_empty: depth 30
reach_late_filed: depth 30
reach_late_head: depth 30
reach_late_keep: depth 30
reach_late_prepend: depth 30
reach_select: expect fail
reach_remove: expect fail
reach_empty: expect fail
reach_move: expect fail
reach_retenant: expect fail
reach_check_due: expect fail
reach_check_pop: expect fail
reach_aside: expect fail
reach_chain_empty: expect fail
reach_late_filed: expect fail
reach_late_head: expect fail
reach_late_keep: expect fail
reach_late_prepend: expect fail

[engines]
abc bmc3

[script]
bounded: read_slang -DFORMAL -GREACH=0 ccd_reset_sync.sv ccd_init_sweep.sv ccd_ram_sp.sv ccd_ram_1r1w.sv ccd_pkg.sv ccd_calendar_pkg.sv ccd_calendar_bank.sv ccd_calendar_memory.sv ccd_calendar_state.sv ccd_calendar_issue.sv ccd_calendar_plan.sv ccd_calendar_link.sv ccd_calendar.sv ccd_formal_wheel.sv ccd_calendar_formal.sv --top ccd_calendar_formal
reach_select: read_slang -DFORMAL -GREACH=1 ccd_reset_sync.sv ccd_init_sweep.sv ccd_ram_sp.sv ccd_ram_1r1w.sv ccd_pkg.sv ccd_calendar_pkg.sv ccd_calendar_bank.sv ccd_calendar_memory.sv ccd_calendar_state.sv ccd_calendar_issue.sv ccd_calendar_plan.sv ccd_calendar_link.sv ccd_calendar.sv ccd_formal_wheel.sv ccd_calendar_formal.sv --top ccd_calendar_formal
reach_remove: read_slang -DFORMAL -GREACH=2 ccd_reset_sync.sv ccd_init_sweep.sv ccd_ram_sp.sv ccd_ram_1r1w.sv ccd_pkg.sv ccd_calendar_pkg.sv ccd_calendar_bank.sv ccd_calendar_memory.sv ccd_calendar_state.sv ccd_calendar_issue.sv ccd_calendar_plan.sv ccd_calendar_link.sv ccd_calendar.sv ccd_formal_wheel.sv ccd_calendar_formal.sv --top ccd_calendar_formal
reach_empty: read_slang -DFORMAL -GREACH=3 ccd_reset_sync.sv ccd_init_sweep.sv ccd_ram_sp.sv ccd_ram_1r1w.sv ccd_pkg.sv ccd_calendar_pkg.sv ccd_calendar_bank.sv ccd_calendar_memory.sv ccd_calendar_state.sv ccd_calendar_issue.sv ccd_calendar_plan.sv ccd_calendar_link.sv ccd_calendar.sv ccd_formal_wheel.sv ccd_calendar_formal.sv --top ccd_calendar_formal
reach_move: read_slang -DFORMAL -GREACH=4 ccd_reset_sync.sv ccd_init_sweep.sv ccd_ram_sp.sv ccd_ram_1r1w.sv ccd_pkg.sv ccd_calendar_pkg.sv ccd_calendar_bank.sv ccd_calendar_memory.sv ccd_calendar_state.sv ccd_calendar_issue.sv ccd_calendar_plan.sv ccd_calendar_link.sv ccd_calendar.sv ccd_formal_wheel.sv ccd_calendar_formal.sv --top ccd_calendar_formal
reach_retenant: read_slang -DFORMAL -GREACH=5 ccd_reset_sync.sv ccd_init_sweep.sv ccd_ram_sp.sv ccd_ram_1r1w.sv ccd_pkg.sv ccd_calendar_pkg.sv ccd_calendar_bank.sv ccd_calendar_memory.sv ccd_calendar_state.sv ccd_calendar_issue.sv ccd_calendar_plan.sv ccd_calendar_link.sv ccd_calendar.sv ccd_formal_wheel.sv ccd_calendar_formal.sv --top ccd_calendar_formal
reach_check_due: read_slang -DFORMAL -GREACH=6 ccd_reset_sync.sv ccd_init_sweep.sv ccd_ram_sp.sv ccd_ram_1r1w.sv ccd_pkg.sv ccd_calendar_pkg.sv ccd_calendar_bank.sv ccd_calendar_memory.sv ccd_calendar_state.sv ccd_calendar_issue.sv ccd_calendar_plan.sv ccd_calendar_link.sv ccd_calendar.sv ccd_formal_wheel.sv ccd_calendar_formal.sv --top ccd_calendar_formal
reach_check_pop: read_slang -DFORMAL -GREACH=7 ccd_reset_sync.sv ccd_init_sweep.sv ccd_ram_sp.sv ccd_ram_1r1w.sv ccd_pkg.sv ccd_calendar_pkg.sv ccd_calendar_bank.sv ccd_calendar_memory.sv ccd_calendar_state.sv ccd_calendar_issue.sv ccd_calendar_plan.sv ccd_calendar_link.sv ccd_calendar.sv ccd_formal_wheel.sv ccd_calendar_formal.sv --top ccd_calendar_formal
reach_aside: read_slang -DFORMAL -GREACH=8 ccd_reset_sync.sv ccd_init_sweep.sv ccd_ram_sp.sv ccd_ram_1r1w.sv ccd_pkg.sv ccd_calendar_pkg.sv ccd_calendar_bank.sv ccd_calendar_memory.sv ccd_calendar_state.sv ccd_calendar_issue.sv ccd_calendar_plan.sv ccd_calendar_link.sv ccd_calendar.sv ccd_formal_wheel.sv ccd_calendar_formal.sv --top ccd_calendar_formal
reach_chain_empty: read_slang -DFORMAL -GREACH=9 ccd_reset_sync.sv ccd_init_sweep.sv ccd_ram_sp.sv ccd_ram_1r1w.sv ccd_pkg.sv ccd_calendar_pkg.sv ccd_calendar_bank.sv ccd_calendar_memory.sv ccd_calendar_state.sv ccd_calendar_issue.sv ccd_calendar_plan.sv ccd_calendar_link.sv ccd_calendar.sv ccd_formal_wheel.sv ccd_calendar_formal.sv --top ccd_calendar_formal
reach_late_filed: read_slang -DFORMAL -GREACH=10 ccd_reset_sync.sv ccd_init_sweep.sv ccd_ram_sp.sv ccd_ram_1r1w.sv ccd_pkg.sv ccd_calendar_pkg.sv ccd_calendar_bank.sv ccd_calendar_memory.sv ccd_calendar_state.sv ccd_calendar_issue.sv ccd_calendar_plan.sv ccd_calendar_link.sv ccd_calendar.sv ccd_formal_wheel.sv ccd_calendar_formal.sv --top ccd_calendar_formal
reach_late_head: read_slang -DFORMAL -GREACH=11 ccd_reset_sync.sv ccd_init_sweep.sv ccd_ram_sp.sv ccd_ram_1r1w.sv ccd_pkg.sv ccd_calendar_pkg.sv ccd_calendar_bank.sv ccd_calendar_memory.sv ccd_calendar_state.sv ccd_calendar_issue.sv ccd_calendar_plan.sv ccd_calendar_link.sv ccd_calendar.sv ccd_formal_wheel.sv ccd_calendar_formal.sv --top ccd_calendar_formal
reach_late_keep: read_slang -DFORMAL -GREACH=12 ccd_reset_sync.sv ccd_init_sweep.sv ccd_ram_sp.sv ccd_ram_1r1w.sv ccd_pkg.sv ccd_calendar_pkg.sv ccd_calendar_bank.sv ccd_calendar_memory.sv ccd_calendar_state.sv ccd_calendar_issue.sv ccd_calendar_plan.sv ccd_calendar_link.sv ccd_calendar.sv ccd_formal_wheel.sv ccd_calendar_formal.sv --top ccd_calendar_formal
reach_late_prepend: read_slang -DFORMAL -GREACH=13 ccd_reset_sync.sv ccd_init_sweep.sv ccd_ram_sp.sv ccd_ram_1r1w.sv ccd_pkg.sv ccd_calendar_pkg.sv ccd_calendar_bank.sv ccd_calendar_memory.sv ccd_calendar_state.sv ccd_calendar_issue.sv ccd_calendar_plan.sv ccd_calendar_link.sv ccd_calendar.sv ccd_formal_wheel.sv ccd_calendar_formal.sv --top ccd_calendar_formal
prep -top ccd_calendar_formal
# The banks of the idle ports answer freely, which only widens what is checked
cutpoint ccd_calendar_formal/u_dut.u_memory.u_*_bank.g_port?[0123567]?.* t:* %i

[files]
rtl/common/ccd_reset_sync.sv
rtl/common/ccd_init_sweep.sv
rtl/common/ccd_ram_sp.sv
rtl/common/ccd_ram_1r1w.sv
build/formal/sizes/calendar/ccd_pkg.sv
rtl/calendar/ccd_calendar_pkg.sv
rtl/calendar/ccd_calendar_bank.sv
rtl/calendar/ccd_calendar_memory.sv
rtl/calendar/ccd_calendar_state.sv
rtl/calendar/ccd_calendar_issue.sv
rtl/calendar/ccd_calendar_plan.sv
rtl/calendar/ccd_calendar_link.sv
rtl/calendar/ccd_calendar.sv
dv/formal/ccd_formal_wheel.sv
dv/formal/ccd_calendar_formal.sv
