[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL ccd_pkg.sv ccd_sched_pkg.sv ccd_tenant_select.sv ccd_tenant_select_formal.sv --top ccd_tenant_select_formal
prep -top ccd_tenant_select_formal

[files]
rtl/ccd_pkg.sv
rtl/sched/ccd_sched_pkg.sv
rtl/sched/ccd_tenant_select.sv
dv/formal/ccd_tenant_select_formal.sv
