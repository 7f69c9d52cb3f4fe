// Unit testbenches of the shared wrappers
-f rtl/ccd_macros_sim.f
-f rtl/ccd_common.f
-f rtl/ccd_common_sva.f
dv/unit/common/ccd_ram_sp_tb.sv
dv/unit/common/ccd_ram_1r1w_tb.sv
dv/unit/common/ccd_fifo_tb.sv
dv/unit/common/ccd_axis_slice_tb.sv
dv/unit/common/ccd_reset_sync_tb.sv
