// Cover points of the coverage plan, bound into the units
dv/coverage/ccd_cover_top.sv
dv/coverage/ccd_cover_calendar.sv
dv/coverage/ccd_cover_aside.sv
dv/coverage/ccd_cover_tcont.sv
dv/coverage/ccd_cover_tenant.sv
dv/coverage/ccd_cover_packer.sv
dv/coverage/ccd_cover_hint.sv
dv/coverage/ccd_cover_poll.sv
dv/coverage/ccd_cover_ingest.sv
dv/coverage/ccd_cover_stats.sv
dv/coverage/ccd_cover_bind.sv
dv/coverage/ccd_cover_calendar_bind.sv
