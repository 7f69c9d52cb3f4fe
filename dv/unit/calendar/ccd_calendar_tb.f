// Calendar unit testbench
-f rtl/ccd_macros_sim.f
-f rtl/ccd_calendar.f
-f rtl/ccd_common_sva.f
rtl/sva/ccd_calendar_sva.sv
dv/coverage/ccd_cover_calendar.sv
dv/coverage/ccd_cover_calendar_bind.sv
dv/unit/calendar/ccd_calendar_model_pkg.sv
dv/unit/calendar/ccd_calendar_tb.sv
