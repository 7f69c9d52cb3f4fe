// Frame sequencer, placer, packer and map writer
-f rtl/ccd_common.f
rtl/ccd_pkg.sv
rtl/backend/ccd_frame_seq.sv
rtl/backend/ccd_hint_store.sv
rtl/backend/ccd_placer_capacity.sv
rtl/backend/ccd_placer.sv
rtl/backend/ccd_cfg_read_share.sv
rtl/backend/ccd_grant_table.sv
rtl/backend/ccd_packer.sv
rtl/backend/ccd_map_writer.sv
