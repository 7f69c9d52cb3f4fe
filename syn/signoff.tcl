# =============================================================================
# signoff.tcl
# Routing and timing figures of a routed unit
# =============================================================================

# Runs after the final report of the flow, with the extracted parasitics
# loaded and the clocks propagated. The file is read by syn/read_reports.py,
# so its lines keep one fixed form.
set signoff_path $::env(REPORTS_DIR)/6_signoff.txt
set signoff [open $signoff_path w]

puts $signoff "unit $::env(DESIGN_NAME)"

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------

# A signal net with two or more pins and no wire is left unrouted.
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  set type [$net getSigType]
  if {$type eq "POWER" || $type eq "GROUND"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
set instances 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set type [[$inst getMaster] getType]
  if {$type eq "BLOCK"} {
    incr macros
  } elseif {$type eq "CORE"} {
    incr instances
  }
}
puts $signoff "cells $instances"
puts $signoff "macros $macros"
puts $signoff "nets $signal_nets"
puts $signoff "unrouted $unrouted_nets"

# -----------------------------------------------------------------------------
# Timing per corner
# -----------------------------------------------------------------------------

# Data ends are register data pins, macro inputs and outputs. The set and
# reset pins, which STA lists among the data pins as well, have recovery and
# removal checks of their own.
set reset_ends [all_registers -async_pins]
set data_ends [concat [delete_from_list [all_registers -data_pins] $reset_ends] [all_outputs]]

proc worst_path {corner delay ends} {
  if {[llength $ends] == 0} {
    return "none none none"
  }
  set paths [find_timing_paths -path_delay $delay -corner $corner -to $ends \
    -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    return "none none none"
  }
  set path [lindex $paths 0]
  set start_pin [get_full_name [get_property $path startpoint]]
  set end_pin [get_full_name [get_property $path endpoint]]
  return [format "%.2f %s %s" [get_property $path slack] $start_pin $end_pin]
}

foreach corner $::env(CORNERS) {
  foreach {check delay ends} [list setup max $data_ends hold min $data_ends \
                                recovery max $reset_ends removal min $reset_ends] {
    puts $signoff "path $corner $check [worst_path $corner $delay $ends]"
  }
  report_checks -path_delay max -corner $corner -format end -group_path_count 5 \
    > $::env(REPORTS_DIR)/6_signoff_${corner}_setup.rpt
  report_checks -path_delay min -corner $corner -format end -group_path_count 5 \
    > $::env(REPORTS_DIR)/6_signoff_${corner}_hold.rpt
  report_checks -path_delay max -corner $corner -fields {fanout cap slew} \
    >> $::env(REPORTS_DIR)/6_signoff_${corner}_setup.rpt
  report_checks -path_delay min -corner $corner -fields {fanout cap slew} \
    >> $::env(REPORTS_DIR)/6_signoff_${corner}_hold.rpt
  if {[llength $reset_ends] > 0} {
    report_checks -path_delay min_max -corner $corner -to $reset_ends -fields {fanout cap slew} \
      > $::env(REPORTS_DIR)/6_signoff_${corner}_reset.rpt
  }
}

puts $signoff "end"
close $signoff
