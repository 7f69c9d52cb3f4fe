// =============================================================================
// lint_waivers.vlt
// Lint waivers, each with its reason
// =============================================================================

`verilator_config

// The last macro column of a RAM wrapper can be wider than the word. Its spare
// read bits have no reader.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/ccd_ram_*.sv" -match "*'read_tile_s1'*"
