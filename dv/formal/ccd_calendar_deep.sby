[options]
mode bmc
aigsmt none
depth 33

[engines]
abc bmc3

[script]
read_slang -DFORMAL -GREACH=0 ccd_reset_sync.sv ccd_init_sweep.sv ccd_ram_sp.sv ccd_ram_1r1w.sv ccd_pkg.sv ccd_calendar_pkg.sv ccd_calendar_bank.sv ccd_calendar_memory.sv ccd_calendar_state.sv ccd_calendar_issue.sv ccd_calendar_plan.sv ccd_calendar_link.sv ccd_calendar.sv ccd_formal_wheel.sv ccd_calendar_formal.sv --top ccd_calendar_formal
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
