// Overrun testbench of the frame sequencer and the configuration bank
+incdir+dv/unit
-f rtl/ccd_macros_sim.f
-f rtl/ccd_host.f
rtl/backend/ccd_frame_seq.sv
-f rtl/ccd_common_sva.f
-f rtl/ccd_host_sva.f
rtl/sva/ccd_frame_seq_sva.sv
dv/unit/frame_seq/ccd_frame_seq_tb.sv
