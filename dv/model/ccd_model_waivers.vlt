// =============================================================================
// ccd_model_waivers.vlt
// Lint waivers of the reference model, each with its reason
// =============================================================================

`verilator_config

// The model computes in int and longint, and table fields and frame numbers
// are widened into them on purpose.
lint_off -rule WIDTHEXPAND -file "*dv/model/ccd_model_*"

// The shared package holds register offsets and widths that only the RTL reads.
lint_off -rule UNUSEDPARAM -file "*rtl/ccd_pkg.sv"

// Each package holds several classes, so its file name cannot match them all.
lint_off -rule DECLFILENAME -file "*dv/model/ccd_*"

// Model and testbench functions take int arguments and whole table entries
// and read only the bits that a rule needs.  Members of the build state are
// read through a handle from the port class.
lint_off -rule UNUSEDSIGNAL -file "*dv/model/ccd_model_*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/model/ccd_model_tb.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/model/ccd_model_tb.sv"
