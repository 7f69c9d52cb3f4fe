// Calendar unit
-f rtl/ccd_common.f
rtl/ccd_pkg.sv
rtl/calendar/ccd_calendar_pkg.sv
rtl/calendar/ccd_calendar_bank.sv
rtl/calendar/ccd_calendar_memory.sv
rtl/calendar/ccd_calendar_state.sv
rtl/calendar/ccd_calendar_issue.sv
rtl/calendar/ccd_calendar_plan.sv
rtl/calendar/ccd_calendar_link.sv
rtl/calendar/ccd_calendar.sv
