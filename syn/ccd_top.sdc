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
# Budgets
# -----------------------------------------------------------------------------

# A path between two units runs from a register of the driving unit to a
# register of the receiving unit in one period. The driving unit takes the
# share of its signal up to its port, the wiring between the units takes the
# wire margin, and the receiving unit has the rest. An output therefore has an
# output delay of the period less its share, and the input that it drives an
# input delay of the same share plus the wire margin. Shares are fractions of
# the period.
set wire_margin   0.10
set outside_share 0.20

# Share of each signal by its name at the driving unit, the first pattern that
# matches counting. Most signals leave their unit from a register. The larger
# shares belong to the pass updates and to the flags, statistics and queries
# of the two schedulers, which carry logic after their registers. A signal
# that a unit passes on from one of its inputs has a share of at least that
# input's share, the wire margin and the gates between them.
set signal_shares {
  seq_all_phase_start_late  0.40
  seq_reg_cut               0.40
  seq_*                     0.15
  share_cfg_tcont_req_*     0.45
  cfg_sla_tcont_rsp_*       0.40
  cfg_plc_tcont_rsp_*       0.40
  cfg_all_*                 0.17
  sla_tns_pass_busy         0.25
  sla_tns_pass_*            0.14
  sla_pck_alloc*            0.17
  sla_tcs_op*               0.30
  tcs_sla_op_ready          0.53
  tcs_tns_idle              0.55
  tcs_tns_backlogged        0.40
  tcs_tns_next_tcont        0.15
  tcs_tns_current           0.15
  tcs_cal_req*              0.25
  cal_tcs_req_ready         0.30
  cal_tcs_occupied          0.18
  tns_sts_stat*             0.70
  tns_pck_query_valid       0.75
  tns_pck_query_tcont       0.47
  tns_pck_query_onu         0.47
  tns_tcs_cmd*              0.30
  pck_tns_query_*           0.13
  pck_map_rec_ready         0.35
  pck_seq_done              0.55
  sync_rst_n                0.20
  *                         0.25
}

# Unit ports that ccd_top connects to a signal of another name. The rst_n of
# every unit is the output of the reset synchronizer (sync_rst_n).
set port_signals {
  ccd_cfg_bank      sla_cfg_tcont_req_valid   share_cfg_tcont_req_valid
  ccd_cfg_bank      sla_cfg_tcont_req_port    share_cfg_tcont_req_port
  ccd_cfg_bank      sla_cfg_tcont_req_index   share_cfg_tcont_req_index
  ccd_cfg_bank      cfg_sla_tcont_rsp_valid   cfg_share_tcont_rsp_valid
  ccd_cfg_bank      cfg_sla_tcont_rsp_entry   cfg_share_tcont_rsp_entry
  ccd_cfg_bank      cfg_sla_tcont_rsp_profile cfg_share_tcont_rsp_profile
  ccd_report_ingest seq_all_phase_start       seq_all_phase_start_late
  ccd_tenant_sched  seq_all_phase_start       seq_all_phase_start_late
  ccd_placer        seq_all_phase_start       seq_all_phase_start_late
  ccd_sla_engine    sla_tcs_op_ready          tcs_sla_op_ready
}

# Bits of a unit port that carry signals of different shares, as the design,
# the port, the first and last bit, and the signal. The packer's done passes
# on the map writer's ready, so its bits of the sequencer's done input take
# that share.
set bit_signals {
  ccd_frame_seq     unit_seq_done             56 63     pck_seq_done
}

# Ports of the block, which face logic outside it
set block_ports {frame_sync s_axis_* m_axis_* s_axil_* irq}

proc signal_of {design_name port_name} {
  global port_signals
  if {$port_name eq "rst_n"} {
    return sync_rst_n
  }
  foreach {design port signal} $port_signals {
    if {$design eq $design_name && $port eq $port_name} {
      return $signal
    }
  }
  return $port_name
}

proc bit_signal_of {design_name port_name bit} {
  global bit_signals
  foreach {design port first last signal} $bit_signals {
    if {$design eq $design_name && $port eq $port_name && $bit >= $first && $bit <= $last} {
      return $signal
    }
  }
  return $port_name
}

proc share_of {signal} {
  global signal_shares
  foreach {pattern share} $signal_shares {
    if {[string match $pattern $signal]} {
      return $share
    }
  }
}

proc is_block_port {name} {
  global block_ports
  foreach pattern $block_ports {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}

# Input and output delays of one port, as fractions of the period. A block
# port of a unit also crosses the wiring inside the block.
proc port_delays {design_name port_name direction} {
  global wire_margin outside_share
  if {[is_block_port $port_name]} {
    if {$design_name eq "ccd_top"} {
      return $outside_share
    }
    return [expr {$outside_share + $wire_margin}]
  }
  set share [share_of [signal_of $design_name $port_name]]
  if {$direction eq "input"} {
    return [expr {$share + $wire_margin}]
  }
  return [expr {1.0 - $share}]
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

set reset_port  [get_ports rst_n]
set data_inputs [delete_from_list [all_inputs -no_clocks] $reset_port]

# The ports of a unit face registers of its neighbours on the same clock
# tree, so port delays count from the clock at a register of the unit. From
# a port edge with no clock latency, hold repair filled every input path
# with buffers up to the insertion delay of the tree (440 ps in ccd_packer),
# which then missed setup. Before the clock tree every clock pin has the
# same ideal latency, so the reference changes nothing there.
set port_clock_pin [lindex [all_registers -clock_pins] 0]

# Ports grouped by delay, one command a group
array set ports_by_delay {}
foreach port $data_inputs {
  set full_name [get_full_name $port]
  set name [regsub {\[[0-9]+\]$} $full_name {}]
  if {[regexp {\[([0-9]+)\]$} $full_name -> bit]} {
    set name [bit_signal_of $design_name $name $bit]
  }
  lappend ports_by_delay(input,[port_delays $design_name $name input]) $port
}
foreach port [all_outputs] {
  set name [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
  lappend ports_by_delay(output,[port_delays $design_name $name output]) $port
}

foreach key [array names ports_by_delay] {
  lassign [split $key ,] direction fraction
  set delay [expr {$fraction * $clock_period}]
  if {$direction eq "input"} {
    set_input_delay -clock clk -reference_pin $port_clock_pin -max $delay $ports_by_delay($key)
    set_input_delay -clock clk -reference_pin $port_clock_pin -min 0 $ports_by_delay($key)
  } else {
    set_output_delay -clock clk -reference_pin $port_clock_pin -max $delay $ports_by_delay($key)
    set_output_delay -clock clk -reference_pin $port_clock_pin -min 0 $ports_by_delay($key)
  }
}

# Every input is driven by a buffer and every output drives four buffer
# inputs, the load that the platform's own synthesis takes
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.9 [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------

if {$design_name eq "ccd_top" || $design_name eq "ccd_reset_sync"} {
  # rst_n of the block is asserted asynchronously and reaches nothing but the
  # reset synchronizer, so no path from the pin has a relation to clk. The
  # release from the synchronizer to every register reset is timed.
  set_input_delay -clock clk -max [expr {$outside_share * $clock_period}] $reset_port
  set_input_delay -clock clk -min 0 $reset_port
  set_false_path -from $reset_port
} else {
  # rst_n of a unit is the output of the synchronizer, released on clk, so
  # its recovery and removal are timed like data. The share of sync_rst_n
  # covers the synchronizer and the reset buffers of the block.
  set reset_delay [expr {[port_delays $design_name rst_n input] * $clock_period}]
  set_input_delay -clock clk -reference_pin $port_clock_pin -max $reset_delay $reset_port
  set_input_delay -clock clk -reference_pin $port_clock_pin -min 0 $reset_port
}
