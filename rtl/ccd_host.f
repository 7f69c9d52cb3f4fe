// Host side: registers, configuration bank and statistics
rtl/ccd_pkg.sv
-f rtl/ccd_common.f
rtl/host/ccd_regs_events.sv
rtl/host/ccd_regs.sv
rtl/host/ccd_cfg_small.sv
rtl/host/ccd_cfg_large.sv
rtl/host/ccd_cfg_admission.sv
rtl/host/ccd_cfg_bank.sv
rtl/host/ccd_stats.sv
