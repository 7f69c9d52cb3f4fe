// =============================================================================
// lint_waivers.vlt
// Lint waivers, each with its reason
// =============================================================================

`verilator_config

// The last macro column of a RAM wrapper can be wider than the word. Its spare
// read bits have no reader.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/ccd_ram_*.sv" -match "*'read_tile_s1'*"

// Every unit uses only part of the shared constants, so an unused package
// parameter is expected in every build.
lint_off -rule UNUSEDPARAM -file "*rtl/ccd_pkg.sv"

// Read only by the bound checkers, which lint does not load.
lint_off -rule UNUSEDSIGNAL -file "*rtl/backend/ccd_packer.sv" -match "*'overflow_s1'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/backend/ccd_grant_table.sv" -match "*'queue_ready'*"
lint_off -rule UNUSEDPARAM -file "*rtl/pass/ccd_pass_pkg.sv"

// Unit outputs that the top level does not need are left open on purpose.
lint_off -rule PINCONNECTEMPTY -file "*rtl/ccd_top.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/sched/ccd_sched_pkg.sv"
