# =============================================================================
# ccd_top.sdc
# Clock and port constraints of the block and its units
# =============================================================================

# Times are in ps, the time unit of the ASAP7 Liberty files. DESIGN_NAME names
# the module being built, the block (ccd_top) or one of its units.
set clock_period 3215
set design_name  $::env(DESIGN_NAME)

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

create_clock -name clk -period $clock_period [get_ports clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------

# Logic outside the block gets a fifth of the period at every port.
set port_delay_max [expr {0.2 * $clock_period}]
set port_delay_min 0

set reset_port  [get_ports rst_n]
set data_inputs [delete_from_list [all_inputs -no_clocks] $reset_port]

# The ports of a unit face registers of its neighbours on the same clock
# tree, so port delays count from the clock at a register of the unit. From
# a port edge with no clock latency, hold repair filled every input path
# with buffers up to the insertion delay of the tree (440 ps in ccd_packer),
# which then missed setup. Before the clock tree every clock pin has the
# same ideal latency, so the reference changes nothing there.
set port_clock_pin [lindex [all_registers -clock_pins] 0]

if {[llength $data_inputs] > 0} {
  set_input_delay -clock clk -reference_pin $port_clock_pin -max $port_delay_max $data_inputs
  set_input_delay -clock clk -reference_pin $port_clock_pin -min $port_delay_min $data_inputs
}
set_output_delay -clock clk -reference_pin $port_clock_pin -max $port_delay_max [all_outputs]
set_output_delay -clock clk -reference_pin $port_clock_pin -min $port_delay_min [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------

if {$design_name eq "ccd_top" || $design_name eq "ccd_reset_sync"} {
  # rst_n of the block is asserted asynchronously and reaches nothing but the
  # reset synchronizer, so no path from the pin has a relation to clk. The
  # release from the synchronizer to every register reset is timed.
  set_input_delay -clock clk -max $port_delay_max $reset_port
  set_input_delay -clock clk -min $port_delay_min $reset_port
  set_false_path -from $reset_port
} else {
  # rst_n of a unit is the output of the synchronizer, released on clk, so
  # its recovery and removal are timed like data.
  set_input_delay -clock clk -reference_pin $port_clock_pin -max $port_delay_max $reset_port
  set_input_delay -clock clk -reference_pin $port_clock_pin -min $port_delay_min $reset_port
}
