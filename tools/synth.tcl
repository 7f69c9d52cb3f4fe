# =============================================================================
# synth.tcl
# gatesyn script for one build at the slow corner
# =============================================================================

# Words: output folder, top, SDC file, then file lists and -Gname=value
# parameters in any order.
lassign $argv out_dir top sdc_file
set build_words [lrange $argv 3 end]

set platform_lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------

# Reads a list the way the simulator and lint read it: -f paths count from the
# working folder, -F paths from the list's own folder.
proc read_file_list {list_path} {
  global source_files include_dirs defines
  set channel [open $list_path r]
  set text [read $channel]
  close $channel
  regsub -all -line {//.*$} $text {} text
  set words [regexp -all -inline {\S+} $text]
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    switch -glob -- $word {
      -f {
        incr index
        read_file_list [lindex $words $index]
      }
      -F {
        incr index
        read_file_list [file join [file dirname $list_path] [lindex $words $index]]
      }
      +incdir+* {
        foreach dir [lrange [split $word +] 2 end] {
          if {$dir ne ""} {
            lappend include_dirs $dir
          }
        }
      }
      +define+* {
        foreach define [lrange [split $word +] 2 end] {
          if {$define ne ""} {
            lappend defines $define
          }
        }
      }
      -* -
      +* {
        error "file list $list_path: option $word is not understood"
      }
      default {
        lappend source_files $word
      }
    }
  }
}

set source_files {}
set include_dirs {}
set defines {}
set parameters {}

foreach word $build_words {
  if {[string match -G* $word]} {
    lappend parameters [string range $word 2 end]
  } else {
    read_file_list $word
  }
}

if {[llength $source_files] == 0} {
  error "no source files in [join $build_words]"
}

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

# Slow corner, RVT, as WC_NLDM_LIB_FILES of the platform names them. The first
# file sets the time unit (ps) for the SDC and the reports.
set cell_libs {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
}

# Cells the platform keeps out of every design
set dont_use_cells {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Two threads unless SYNTH_THREADS says otherwise. The netlist is the same at
# any thread count.
if {[info exists ::env(SYNTH_THREADS)]} {
  set_thread_count $::env(SYNTH_THREADS)
} else {
  set_thread_count 2
}

foreach lib $cell_libs {
  read_liberty -dont_use $dont_use_cells $platform_lib_dir/$lib
}

# The macros that the RAM wrappers may place, read last
set macro_list_channel [open rtl/ccd_macros_sim.f r]
set macro_list [read $macro_list_channel]
close $macro_list_channel
regsub -all -line {//.*$} $macro_list {} macro_list
foreach model [regexp -all -inline {\S+} $macro_list] {
  read_liberty $platform_lib_dir/[file rootname [file tail $model]].lib
}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

# Registers keep the polarity of the source, so the equivalence check can pair
# them.
set_design_rules -same_polarity
set_reset_inputs rst_n

# Every unit registers its own copy of the port wheel. Merging the copies
# leaves one register driving the whole block, which no placement can time,
# so in the block equal registers are kept apart. A unit alone has one copy,
# and there the setting cost tcont_sched 450 ps of setup slack.
if {$top eq "ccd_top"} {
  set_keep_registers
}

set read_options [list -top $top -ignore_assertions]
foreach dir $include_dirs {
  lappend read_options -include $dir
}
foreach define $defines {
  lappend read_options -define $define
}
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options {*}$source_files

read_sdc $sdc_file

synthesize -stages $out_dir/stages

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

write_netlist $out_dir/netlist.v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_estimate -path_count 4 > $out_dir/estimate.txt

# Data ends: register data pins, macro inputs and outputs. Reset ends:
# asynchronous set and reset pins, whose recovery is judged apart. A reset net
# has no buffers before layout, but gatesyn times a net that wide as buffered,
# with a tree estimated from its fan-out (240 ps for the 31,470 resets of
# ccd_tenant_sched), so recovery is judged on that estimate here and on the
# real tree in layout.
set macro_cells [get_cells -quiet -filter is_macro==true *]
set macro_inputs {}
if {[llength $macro_cells] > 0} {
  set macro_inputs [get_pins -quiet -of_objects $macro_cells -filter direction==input]
}
# gatesyn lists the set and reset pins among the data pins of a register.
set reset_ends [all_registers -async_pins]
set register_data_pins [delete_from_list [all_registers -data_pins] $reset_ends]
set data_ends [concat $register_data_pins $macro_inputs [all_outputs]]

report_checks -to $data_ends -path_count 20 > $out_dir/timing.rpt
report_checks -to $data_ends -path_count 5000 -format end > $out_dir/timing_ends.rpt

# Paths inside the block, free of the port budgets
set inner_starts [concat [all_registers -cells] $macro_cells]
set inner_ends [concat $register_data_pins $macro_inputs]
report_checks -from $inner_starts -to $inner_ends -path_count 5 > $out_dir/timing_inner.rpt
if {[llength $reset_ends] > 0} {
  report_checks -to $reset_ends -path_count 5 > $out_dir/timing_reset.rpt
}

# Registers with a set or reset pin none of whose such pins a timed path
# reaches. The second pin of a set and reset cell is tied off and untimed.
array set reset_timed {}
foreach pin $reset_ends {
  set register [file dirname [get_full_name $pin]]
  if {![info exists reset_timed($register)]} {
    set reset_timed($register) 0
  }
  if {[get_property $pin slack_max] < 1e29} {
    set reset_timed($register) 1
  }
}
set untimed_channel [open $out_dir/reset_untimed.txt w]
foreach register [lsort [array names reset_timed]] {
  if {!$reset_timed($register)} {
    puts $untimed_channel $register
  }
}
close $untimed_channel

# Worst slack over every timed end, to show that no end kind was missed above
set slack_channel [open $out_dir/slack_all.txt w]
puts $slack_channel [worst_slack -max]
close $slack_channel
