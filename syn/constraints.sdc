# ============================================================================
# constraints.sdc : PHY logic clock and port timing
# ============================================================================
# Times are in picoseconds, the unit of the ASAP7 libraries.

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clk_name        pk_clk
set clk_period      1875
set clk_uncertainty 50

# The slice's ports, or a unit's when a unit is laid out alone
if {[llength [get_ports -quiet pk_clk]]} {
  set clk_port_name pk_clk
  set rst_port_name pk_rst_n
} else {
  set clk_port_name clk
  set rst_port_name rst_n
}

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]
set_clock_uncertainty -setup $clk_uncertainty [get_clocks $clk_name]
set_clock_uncertainty -hold  20               [get_clocks $clk_name]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# Every port outside the slice is launched and captured by a flop on pk_clk.
# The maximum delays leave the slice 60 percent of the period at its ports,
# and the minimum delays stand for the far flop's clock-to-output time and
# hold requirement.
set in_delay_max   [expr {0.40 * $clk_period}]
set in_delay_min   30
set out_delay_max  [expr {0.40 * $clk_period}]
set out_delay_min  -20

set data_inputs [delete_from_list [all_inputs] [get_ports $clk_port_name]]

set_input_delay  -max $in_delay_max  -clock $clk_name $data_inputs
set_input_delay  -min $in_delay_min  -clock $clk_name $data_inputs
set_output_delay -max $out_delay_max -clock $clk_name [all_outputs]
set_output_delay -min $out_delay_min -clock $clk_name [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# pk_rst_n asserts asynchronously and only reaches the reset synchronizer,
# so it has no timing relation to pk_clk and its budget is not timed. A
# unit's rst_n comes from that synchronizer, a flop on pk_clk, and is timed
# like a data input.
if {$rst_port_name eq "pk_rst_n"} {
  set_false_path -from [get_ports pk_rst_n]
}

# The synchronized reset is one net to every flop and is buffered only
# during placement. Synthesis sets SDC_PRE_PLACE to time data pins alone, and
# recovery and removal are signed off after the reset tree is built.
if {[info exists ::env(SDC_PRE_PLACE)] && $::env(SDC_PRE_PLACE)} {
  set_false_path -to [all_registers -async_pins]
}
