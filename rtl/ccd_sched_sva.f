// Checkers of the two-level scheduler, bound from their own files
rtl/sva/ccd_tcont_bank_sva.sv
rtl/sva/ccd_tcont_sched_sva.sv
rtl/sva/ccd_tenant_sched_sva.sv
rtl/sva/ccd_tenant_charge_sva.sv
rtl/sva/ccd_alloc_count_sva.sv
