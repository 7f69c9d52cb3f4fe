// Packer unit testbench
-f rtl/ccd_macros_sim.f
-f rtl/ccd_common.f
-f rtl/ccd_common_sva.f
rtl/ccd_pkg.sv
rtl/backend/ccd_grant_table.sv
rtl/backend/ccd_packer.sv
rtl/sva/ccd_packer_sva.sv
rtl/sva/ccd_map_order_sva.sv
dv/unit/packer/ccd_packer_tb.sv
