// Tag increment testbench
rtl/ccd_pkg.sv
rtl/sched/ccd_sched_pkg.sv
rtl/sched/ccd_tag_inc.sv
dv/unit/tcont_sched/ccd_tag_inc_tb.sv
