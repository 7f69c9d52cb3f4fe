// Checkers of the frame sequencer and the placer, bound from their own files
rtl/sva/ccd_frame_seq_sva.sv
rtl/sva/ccd_placer_sva.sv
