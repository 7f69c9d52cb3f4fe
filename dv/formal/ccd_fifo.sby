[tasks]
depth1
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth1: read_slang -DFORMAL -GDEPTH=1 ccd_fifo.sv ccd_watch_order_sva.sv ccd_fifo_sva.sv ccd_fifo_formal.sv --top ccd_fifo_formal
depth3: read_slang -DFORMAL -GDEPTH=3 ccd_fifo.sv ccd_watch_order_sva.sv ccd_fifo_sva.sv ccd_fifo_formal.sv --top ccd_fifo_formal
depth4: read_slang -DFORMAL -GDEPTH=4 ccd_fifo.sv ccd_watch_order_sva.sv ccd_fifo_sva.sv ccd_fifo_formal.sv --top ccd_fifo_formal
prep -top ccd_fifo_formal

[files]
rtl/common/ccd_fifo.sv
rtl/sva/ccd_watch_order_sva.sv
rtl/sva/ccd_fifo_sva.sv
dv/formal/ccd_fifo_formal.sv
