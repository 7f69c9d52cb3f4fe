// Shared wrappers
rtl/common/ccd_reset_sync.sv
rtl/common/ccd_init_sweep.sv
rtl/common/ccd_ram_sp.sv
rtl/common/ccd_ram_1r1w.sv
rtl/common/ccd_fifo.sv
rtl/common/ccd_axis_slice.sv
