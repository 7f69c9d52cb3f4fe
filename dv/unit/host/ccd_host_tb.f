// Register header test of the host units
+incdir+dv/unit
-f rtl/ccd_macros_sim.f
-f rtl/ccd_host.f
-f rtl/ccd_common_sva.f
-f rtl/ccd_host_sva.f
dv/unit/host/ccd_host_header.c
dv/unit/host/ccd_host_tb.sv
