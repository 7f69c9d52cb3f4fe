// Checkers of the host units, bound from their own files
rtl/sva/ccd_regs_sva.sv
rtl/sva/ccd_cfg_bank_sva.sv
rtl/sva/ccd_stats_sva.sv
