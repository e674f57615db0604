# ============================================================================
# constraints.sdc : PHY logic clock and port timing
# ============================================================================
# Times are in picoseconds, the unit of the ASAP7 libraries.

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clk_name              pk_clk
set clk_period            1875
set clk_uncertainty       50
set clk_hold_uncertainty  20

# The slice, or the unit that is laid out alone
if {[info exists ::env(PK_LAYOUT_TOP)] && $::env(PK_LAYOUT_TOP) ne ""} {
  set layout_top $::env(PK_LAYOUT_TOP)
} else {
  set layout_top pk_slice
}

if {[llength [get_ports -quiet pk_clk]]} {
  set clk_port_name pk_clk
  set rst_port_name pk_rst_n
} else {
  set clk_port_name clk
  set rst_port_name rst_n
}

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]
set_clock_uncertainty -setup $clk_uncertainty      [get_clocks $clk_name]
set_clock_uncertainty -hold  $clk_hold_uncertainty [get_clocks $clk_name]

set data_inputs [delete_from_list [all_inputs] [get_ports $clk_port_name]]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# ----------------------------------------------------------------------------
# Slice port budgets
# ----------------------------------------------------------------------------
# Every port of the slice is launched and captured by a flop on pk_clk
# outside it. The maximum delays leave the slice 60 percent of the period at
# its ports, and the minimum delays stand for the far flop's clock-to-output
# time and hold requirement.
set slice_in_max   [expr {0.40 * $clk_period}]
set slice_in_min   30
set slice_out_max  [expr {0.40 * $clk_period}]
set slice_out_min  -20

# ----------------------------------------------------------------------------
# Unit port budgets
# ----------------------------------------------------------------------------
# A net between units has an arrival budget A at the driver's output and a
# wire allowance W. The driver must have the output valid by A, and the
# receiver takes it at A + W, so a path between units is timed in parts that
# sum to one period less the uncertainty, which only the capturing unit
# charges. A net through a gate of the top level adds that gate's allowance
# to the receiver's input delay. A unit that passes an input to an output
# through logic is checked against both budgets. For hold, every driver
# keeps its output stable for unit_hold after the edge, and every receiver
# assumes exactly that.
set unit_hold 30

proc budget_base {port} {
  regsub {\[[0-9]+\]$} [get_full_name $port] "" name
  return $name
}

proc budget_gate {gated name} {
  foreach {pattern share} $gated {
    if {[string match $pattern $name]} {
      return $share
    }
  }
  return 0
}

proc budget_arrival {driver} {
  foreach {pattern share} $::budget_arrival {
    if {[string match $pattern $driver]} {
      return $share
    }
  }
  return $::budget_flop
}

proc budget_lookup {table unit} {
  if {[dict exists $table $unit]} {
    return [dict get $table $unit]
  }
  return {}
}

if {$layout_top eq "pk_slice"} {
  set slice_inputs  $data_inputs
  set slice_outputs [all_outputs]
} else {
  set budget_dir [file dirname [info script]]
  if {[info exists ::env(PK_SYN_DIR)]} {
    set budget_dir $::env(PK_SYN_DIR)
  }
  source [file join $budget_dir budgets.tcl]

  set own_slice_ports [budget_lookup $budget_slice_ports $layout_top]
  set own_drivers     [budget_lookup $budget_drivers $layout_top]
  set own_gated       [budget_lookup $budget_gated $layout_top]
  set own_shared      [budget_lookup $budget_shared_outputs $layout_top]

  # Ports grouped by their delay, so each group takes one command
  set slice_inputs  {}
  set slice_outputs {}
  set input_groups  [dict create]
  set output_groups [dict create]

  foreach port $data_inputs {
    set name [budget_base $port]
    if {[lsearch -exact $own_slice_ports $name] >= 0} {
      lappend slice_inputs $port
      continue
    }
    set driver $name
    if {[dict exists $own_drivers $name]} {
      set driver [dict get $own_drivers $name]
    }
    set share [expr {[budget_arrival $driver] + $budget_wire + [budget_gate $own_gated $name]}]
    dict lappend input_groups [expr {round($share * $clk_period)}] $port
  }

  foreach port [all_outputs] {
    set name [budget_base $port]
    if {[lsearch -exact $own_slice_ports $name] >= 0} {
      lappend slice_outputs $port
      continue
    }
    set arrival [expr {round([budget_arrival $name] * $clk_period)}]
    set hold    [expr {$clk_hold_uncertainty - $unit_hold}]
    if {[lsearch -exact $own_shared $name] >= 0} {
      set hold [expr {min($hold, $slice_out_min)}]
    }
    dict lappend output_groups [list [expr {$clk_period - $clk_uncertainty - $arrival}] $hold] $port
  }

  dict for {delay ports} $input_groups {
    set_input_delay -max $delay      -clock $clk_name $ports
    set_input_delay -min $unit_hold  -clock $clk_name $ports
  }
  dict for {delays ports} $output_groups {
    lassign $delays delay_max delay_min
    set_output_delay -max $delay_max -clock $clk_name $ports
    set_output_delay -min $delay_min -clock $clk_name $ports
  }
}

if {[llength $slice_inputs]} {
  set_input_delay  -max $slice_in_max  -clock $clk_name $slice_inputs
  set_input_delay  -min $slice_in_min  -clock $clk_name $slice_inputs
}
if {[llength $slice_outputs]} {
  set_output_delay -max $slice_out_max -clock $clk_name $slice_outputs
  set_output_delay -min $slice_out_min -clock $clk_name $slice_outputs
}

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# pk_rst_n asserts asynchronously and only reaches the reset synchronizer,
# so it has no timing relation to pk_clk and its budget is not timed. A
# unit's rst_n comes from that synchronizer in pk_glue and is timed like any
# other net between units.
if {$rst_port_name eq "pk_rst_n"} {
  set_false_path -from [get_ports pk_rst_n]
}

# The synchronized reset is one net to every flop and is buffered only
# during placement. Synthesis sets SDC_PRE_PLACE to time data pins alone, and
# recovery and removal are signed off after the reset tree is built.
if {[info exists ::env(SDC_PRE_PLACE)] && $::env(SDC_PRE_PLACE)} {
  set_false_path -to [all_registers -async_pins]
}
