// ============================================================================
// ccd_tb_waivers.vlt  Lint waivers of the top-level testbench
// ============================================================================

`verilator_config

// Testbench arithmetic is done in int and longint, and record fields are
// widened into it on purpose.
lint_off -rule WIDTHEXPAND -file "*dv/tb/ccd_tb_*"
lint_off -rule WIDTHEXPAND -file "*dv/bfm/ccd_*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/ccd_tb_*"
lint_off -rule WIDTHTRUNC -file "*dv/bfm/ccd_*"
