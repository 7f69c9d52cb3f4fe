[tasks]
bounded
reach_first
reach_quiet
reach_last

[options]
mode bmc
aigsmt none
bounded: depth 30
reach_first: depth 30
reach_quiet: depth 30
reach_last: depth 30
reach_first: expect fail
reach_quiet: expect fail
reach_last: expect fail

[engines]
abc bmc3

[script]
bounded: read_slang -DFORMAL -GREACH=0 ccd_reset_sync.sv ccd_init_sweep.sv ccd_ram_sp.sv ccd_ram_1r1w.sv ccd_fifo.sv ccd_pkg.sv ccd_grant_table.sv ccd_packer.sv ccd_map_order_sva.sv ccd_formal_wheel.sv ccd_packer_formal.sv --top ccd_packer_formal
reach_first: read_slang -DFORMAL -GREACH=1 ccd_reset_sync.sv ccd_init_sweep.sv ccd_ram_sp.sv ccd_ram_1r1w.sv ccd_fifo.sv ccd_pkg.sv ccd_grant_table.sv ccd_packer.sv ccd_map_order_sva.sv ccd_formal_wheel.sv ccd_packer_formal.sv --top ccd_packer_formal
reach_quiet: read_slang -DFORMAL -GREACH=2 ccd_reset_sync.sv ccd_init_sweep.sv ccd_ram_sp.sv ccd_ram_1r1w.sv ccd_fifo.sv ccd_pkg.sv ccd_grant_table.sv ccd_packer.sv ccd_map_order_sva.sv ccd_formal_wheel.sv ccd_packer_formal.sv --top ccd_packer_formal
reach_last: read_slang -DFORMAL -GREACH=3 ccd_reset_sync.sv ccd_init_sweep.sv ccd_ram_sp.sv ccd_ram_1r1w.sv ccd_fifo.sv ccd_pkg.sv ccd_grant_table.sv ccd_packer.sv ccd_map_order_sva.sv ccd_formal_wheel.sv ccd_packer_formal.sv --top ccd_packer_formal
prep -top ccd_packer_formal
# The grant table memories answer freely, which only widens what is checked
cutpoint ccd_packer_formal/u_dut.u_grant_table.* t:* %i

[files]
rtl/common/ccd_reset_sync.sv
rtl/common/ccd_init_sweep.sv
rtl/common/ccd_ram_sp.sv
rtl/common/ccd_ram_1r1w.sv
rtl/common/ccd_fifo.sv
build/formal/sizes/packer/ccd_pkg.sv
rtl/backend/ccd_grant_table.sv
rtl/backend/ccd_packer.sv
rtl/sva/ccd_map_order_sva.sv
dv/formal/ccd_formal_wheel.sv
dv/formal/ccd_packer_formal.sv

