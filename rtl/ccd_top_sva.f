// Checkers of every unit of the top level, bound from their own files
-f rtl/ccd_common_sva.f
-f rtl/ccd_host_sva.f
-f rtl/ccd_pass_sva.f
-f rtl/ccd_sched_sva.f
-f rtl/ccd_backend_sva.f
rtl/sva/ccd_calendar_sva.sv
rtl/sva/ccd_cfg_read_share_sva.sv
rtl/sva/ccd_packer_sva.sv
rtl/sva/ccd_map_writer_sva.sv
rtl/sva/ccd_map_order_sva.sv
rtl/sva/ccd_build_bound_sva.sv
rtl/sva/ccd_alloc_count_bind.sv
