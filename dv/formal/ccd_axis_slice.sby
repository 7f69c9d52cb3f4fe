[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL ccd_axis_slice.sv ccd_watch_order_sva.sv ccd_release_count_sva.sv ccd_axis_slice_sva.sv ccd_axis_slice_formal.sv --top ccd_axis_slice_formal
prep -top ccd_axis_slice_formal

[files]
rtl/common/ccd_axis_slice.sv
rtl/sva/ccd_watch_order_sva.sv
rtl/sva/ccd_release_count_sva.sv
rtl/sva/ccd_axis_slice_sva.sv
dv/formal/ccd_axis_slice_formal.sv
