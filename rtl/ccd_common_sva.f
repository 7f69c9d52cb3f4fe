// Helpers that the unit checkers instantiate
rtl/sva/ccd_release_count_sva.sv
rtl/sva/ccd_late_own_sva.sv
// Checkers of the shared wrappers, bound from ccd_common_bind.sv
rtl/sva/ccd_reset_sync_sva.sv
rtl/sva/ccd_ram_sp_sva.sv
rtl/sva/ccd_ram_1r1w_sva.sv
rtl/sva/ccd_watch_order_sva.sv
rtl/sva/ccd_fifo_sva.sv
rtl/sva/ccd_axis_slice_sva.sv
rtl/sva/ccd_common_bind.sv
