# ============================================================================
# pnr_top.tcl : top-level checks of the routed slice
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set report_path $::env(PK_TOP_REPORT)
set report [open $report_path w]
set period [get_property [get_clocks pk_clk] period]

# ----------------------------------------------------------------------------
# Names
# ----------------------------------------------------------------------------
# Synthesis names every cell of a unit or of the edge select under the
# instance path of its module. The owner compares keep plain synthesis
# names, and the cells that layout adds (buffers, hold cells, clock tree)
# have names of their own. Timing repair also rebuilds gates of the units
# and of the top under new names, which tell no unit, so a net through such
# a gate is listed apart.
proc cell_unit {name} {
  if {[regexp {^(?:g_[a-z]+\.)?(u_[a-z_]+)\.} $name -> unit]} {
    return $unit
  }
  return ""
}

proc is_owner_gate {name} {
  return [regexp {^_[0-9]+_$} $name]
}

proc pin_cell_name {pin} {
  return [get_full_name [get_cells -of_objects $pin]]
}

proc max_arrival {pin} {
  return [expr {max([get_property $pin arrival_max_rise], [get_property $pin arrival_max_fall])}]
}

proc min_arrival {pin} {
  return [expr {min([get_property $pin arrival_max_rise], [get_property $pin arrival_max_fall])}]
}

proc share {delay} {
  return [format "%.3f T" [expr {$delay / $::period}]]
}

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
set faults {}
set routed [expr {[design_is_routed] ? "all" : "incomplete"}]
if {$routed ne "all"} {
  lappend faults "nets left unrouted"
}

set channel [open [file join $::env(LOG_DIR) 5_2_route.json] r]
set route_metrics [read $channel]
close $channel
if {![regexp {"detailedroute__route__drc_errors":\s*([0-9]+)} $route_metrics -> violations]} {
  set violations "unread"
  lappend faults "router violations not found in the route metrics"
} elseif {$violations > 0} {
  lappend faults "$violations router violations"
}
puts $report "Routed nets: $routed, router violations: $violations"
puts $report ""

# ----------------------------------------------------------------------------
# Worst slack at each corner
# ----------------------------------------------------------------------------
puts $report "Worst slack"
puts $report [format "  %-6s %-6s %10s  %s" corner check slack endpoint]
foreach corner $::env(CORNERS) {
  foreach {delay check} {max setup min hold} {
    set worst ""
    foreach path_end [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1] {
      if {$worst eq "" || [get_property $path_end slack] < [get_property $worst slack]} {
        set worst $path_end
      }
    }
    set slack [get_property $worst slack]
    puts $report [format "  %-6s %-6s %10.1f  %s" $corner $check \
      $slack [get_full_name [get_property $worst endpoint]]]
    if {$slack < 0} {
      lappend faults [format "%s %s slack %.1f ps" $corner $check $slack]
    }
  }
}

# Every endpoint that misses, up to 1,000 at each corner, with its start
foreach corner $::env(CORNERS) {
  foreach {delay check} {max setup min hold} {
    set missed [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 \
      -group_path_count 1000 -endpoint_path_count 1]
    if {![llength $missed]} {
      continue
    }
    puts $report ""
    puts $report "Endpoints that miss $check at $corner: [llength $missed]"
    foreach path_end [lrange $missed 0 19] {
      puts $report [format "  %8.1f  %s -> %s" [get_property $path_end slack] \
        [get_full_name [get_property $path_end startpoint]] \
        [get_full_name [get_property $path_end endpoint]]]
    }
  }
}

# ----------------------------------------------------------------------------
# Clock latency by unit
# ----------------------------------------------------------------------------
# The flat tree has no unit clock pin. Each unit's clock arrival is taken
# over the clock pins of its registers and RAM, early at BC and late at WC.
foreach pin [all_registers -clock_pins] {
  set unit [cell_unit [pin_cell_name $pin]]
  if {$unit eq ""} {
    set unit "(top)"
  }
  set early [get_property $pin arrival_min_rise]
  set late  [get_property $pin arrival_max_rise]
  if {![info exists count($unit)]} {
    set count($unit) 0
    set early_sum($unit) 0.0
    set late_sum($unit) 0.0
    set early_low($unit) $early
    set early_high($unit) $early
    set late_low($unit) $late
    set late_high($unit) $late
  }
  incr count($unit)
  set early_sum($unit) [expr {$early_sum($unit) + $early}]
  set late_sum($unit) [expr {$late_sum($unit) + $late}]
  set early_low($unit) [expr {min($early_low($unit), $early)}]
  set early_high($unit) [expr {max($early_high($unit), $early)}]
  set late_low($unit) [expr {min($late_low($unit), $late)}]
  set late_high($unit) [expr {max($late_high($unit), $late)}]
}

puts $report ""
puts $report "Clock latency by unit (ps)"
puts $report [format "  %-12s %7s  %8s %8s %8s  %8s %8s %8s" \
  unit clocked "BC min" "BC mean" "BC max" "WC min" "WC mean" "WC max"]
foreach unit [lsort [array names count]] {
  set early_mean($unit) [expr {$early_sum($unit) / $count($unit)}]
  set late_mean($unit) [expr {$late_sum($unit) / $count($unit)}]
  puts $report [format "  %-12s %7d  %8.1f %8.1f %8.1f  %8.1f %8.1f %8.1f" $unit $count($unit) \
    $early_low($unit) $early_mean($unit) $early_high($unit) \
    $late_low($unit) $late_mean($unit) $late_high($unit)]
}

set early_values {}
set late_values {}
foreach unit [array names count] {
  lappend early_values $early_mean($unit)
  lappend late_values $late_mean($unit)
}
set early_spread [expr {[tcl::mathfunc::max {*}$early_values] - [tcl::mathfunc::min {*}$early_values]}]
set late_spread [expr {[tcl::mathfunc::max {*}$late_values] - [tcl::mathfunc::min {*}$late_values]}]
puts $report [format "  spread of the unit means: BC %.1f ps, WC %.1f ps" $early_spread $late_spread]
close $report

# Worst skew of a timed path, within or between units
report_clock_skew -setup -corner WC -digits 1 >> $report_path
report_clock_skew -hold -corner BC -digits 1 >> $report_path
set report [open $report_path a]

# ----------------------------------------------------------------------------
# Nets between units
# ----------------------------------------------------------------------------
# Every output pin of a unit's cell is followed through the cells that
# belong to no unit (the top's buffers, the owner compares and the edge
# select) to the input pins of other units' cells. A net that passes an
# owner compare or the edge select is sorted with that gate, and the
# synchronized reset with the reset pins it reaches. Through buffers and
# inverters alone the delay follows from the arrivals at both ends, because
# the load pin has no other source.
set crossings {}

proc follow {source unit pin kind parity} {
  set net [get_nets -quiet -of_objects $pin]
  if {$net eq ""} {
    return
  }
  foreach load [get_pins -quiet -of_objects $net] {
    if {[get_property $load direction] ne "input"} {
      continue
    }
    set cell [get_cells -of_objects $load]
    set name [get_full_name $cell]
    set load_unit [cell_unit $name]
    if {$load_unit eq $unit} {
      continue
    }
    if {$load_unit ne "" && $load_unit ne "u_dft_edge"} {
      set load_kind $kind
      if {[regexp {/(SETN|RESETN)$} [get_full_name $load]]} {
        set load_kind reset
      }
      lappend ::crossings [list $load_kind $source $load $parity $load_unit]
      continue
    }
    set next_kind $kind
    set next_parity $parity
    if {$load_unit eq "u_dft_edge"} {
      if {$kind ne "rebuilt"} {
        set next_kind edge
      }
      set next_parity -1
    } elseif {[get_property $cell is_inverter]} {
      if {$parity >= 0} {
        set next_parity [expr {1 - $parity}]
      }
    } elseif {![get_property $cell is_buffer]} {
      if {![is_owner_gate $name]} {
        set next_kind rebuilt
      } elseif {$kind eq "plain"} {
        set next_kind own
      }
      set next_parity -1
    }
    foreach output [get_pins -quiet -of_objects $cell -filter "direction == output"] {
      if {[info exists ::seen($output,$source)]} {
        continue
      }
      set ::seen($output,$source) 1
      follow $source $unit $output $next_kind $next_parity
    }
  }
}

foreach net [get_nets *] {
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin direction] ne "output"} {
      continue
    }
    set unit [cell_unit [pin_cell_name $pin]]
    if {$unit eq "" || $unit eq "u_dft_edge"} {
      continue
    }
    follow $pin $unit $pin plain 0
  }
}
array unset seen

# A crossing through logic gets a bound from the arrivals alone, and those
# with the largest bounds are timed on the worst path through both of their
# pins, until no bound left can beat the worst delay found.
proc chain_delay {source load parity} {
  set rise [get_property $load arrival_max_rise]
  set fall [get_property $load arrival_max_fall]
  if {$parity == 0} {
    return [expr {max($rise - [get_property $source arrival_max_rise],
                      $fall - [get_property $source arrival_max_fall])}]
  }
  return [expr {max($rise - [get_property $source arrival_max_fall],
                    $fall - [get_property $source arrival_max_rise])}]
}

proc path_delay {source load} {
  set path_end [lindex [find_timing_paths -through $source -through $load -path_delay max \
    -corner WC -group_path_count 1 -endpoint_path_count 1] 0]
  if {$path_end eq ""} {
    return ""
  }
  set exit_arrival ""
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {$pin eq $source} {
      set exit_arrival [get_property $point arrival]
    } elseif {$pin eq $load && $exit_arrival ne ""} {
      return [list [expr {[get_property $point arrival] - $exit_arrival}] [get_property $path_end slack]]
    }
  }
  return ""
}

# A load pin that no timed path reaches (a constant, for example) has no
# finite arrival and is counted apart.
foreach crossing $crossings {
  lassign $crossing kind source load parity load_unit
  set first [expr {![info exists counted($kind,$load)]}]
  if {$first} {
    set counted($kind,$load) 1
    incr crossing_count($kind)
  }
  if {$parity >= 0} {
    if {!$first} {
      continue
    }
    if {[catch {list [chain_delay $source $load $parity] $source $load \
                  [get_property $load slack_max]} entry]} {
      incr untimed($kind)
    } else {
      lappend exact($kind) $entry
      set pair "$kind,$source,$load_unit"
      set delay [lindex $entry 0]
      if {![info exists nearest($pair)] || $delay < [lindex $nearest($pair) 0]} {
        set nearest($pair) $entry
      }
    }
  } elseif {![info exists paired($kind,$source,$load)]} {
    set paired($kind,$source,$load) 1
    if {[catch {expr {[max_arrival $load] - [min_arrival $source]}} bound]} {
      if {$first} {
        incr untimed($kind)
      }
    } else {
      lappend bounds($kind) [list $bound $source $load]
    }
  }
}
unset counted
array unset paired

set timing_limit 300
foreach kind [array names bounds] {
  set worst [expr {[info exists exact($kind)] ? [lindex [lsort -real -decreasing -index 0 $exact($kind)] 0 0] : ""}]
  set sorted [lsort -real -decreasing -index 0 $bounds($kind)]
  set timed 0
  foreach entry $sorted {
    lassign $entry bound source load
    if {($worst ne "" && $bound <= $worst) || $timed >= $timing_limit} {
      break
    }
    incr timed
    set result [path_delay $source $load]
    if {$result eq ""} {
      continue
    }
    lassign $result delay slack
    lappend exact($kind) [list $delay $source $load $slack]
    if {$worst eq "" || $delay > $worst} {
      set worst $delay
    }
  }
  set timed_count($kind) $timed
  set left($kind) 0
  foreach entry [lrange $sorted $timed end] {
    if {$worst eq "" || [lindex $entry 0] > $worst} {
      incr left($kind)
    }
  }
}

set limits [dict create plain 0.05 own 0.11 edge 0.20 reset 0.05]
set titles [dict create \
  plain   "Nets between units, top-level route and buffers" \
  own     "Nets through the owner compares" \
  edge    "Nets through the edge select" \
  rebuilt "Nets through gates rebuilt by timing repair" \
  reset   "Synchronized reset to the reset pins of other units"]

foreach kind {plain own edge rebuilt reset} {
  puts $report ""
  if {[dict exists $limits $kind]} {
    set limit [expr {[dict get $limits $kind] * $period}]
    puts $report "[dict get $titles $kind] (WC, limit [dict get $limits $kind] T)"
  } else {
    set limit ""
    puts $report "[dict get $titles $kind] (WC, no allowance)"
  }
  if {![info exists crossing_count($kind)]} {
    puts $report "  none found"
    continue
  }
  set note "$crossing_count($kind) load pins"
  if {[info exists timed_count($kind)]} {
    append note ", $timed_count($kind) pairs of source and load timed on their worst path"
    if {$left($kind)} {
      append note ", $left($kind) bounds above the worst delay left untimed"
    }
  }
  if {[info exists untimed($kind)]} {
    append note ", $untimed($kind) with no timed path"
  }
  if {![info exists exact($kind)]} {
    set exact($kind) {}
  }
  if {$limit ne ""} {
    set over 0
    foreach entry $exact($kind) {
      if {[lindex $entry 0] > $limit} {
        incr over
      }
    }
    append note ", $over of those timed over the limit"
  }
  puts $report "  $note"
  puts $report [format "  %8s %9s %9s  %s" delay share slack "from -> to"]
  foreach entry [lrange [lsort -real -decreasing -index 0 $exact($kind)] 0 9] {
    lassign $entry delay source load slack
    puts $report [format "  %8.1f %9s %9.1f  %s -> %s" $delay [share $delay] $slack \
      [get_full_name $source] [get_full_name $load]]
  }

  # The delay to the farthest load includes the fan-out of the receiving
  # unit, which a unit laid out alone builds inside itself. The delay to
  # the nearest load of each receiving unit stands for the route to its
  # port.
  set pairs {}
  foreach key [array names nearest "$kind,*"] {
    lappend pairs $nearest($key)
  }
  if {[llength $pairs]} {
    set over 0
    foreach entry $pairs {
      if {$limit ne "" && [lindex $entry 0] > $limit} {
        incr over
      }
    }
    puts $report "  to the nearest load of each receiving unit, [llength $pairs] unit inputs,\
      $over over the limit"
    foreach entry [lrange [lsort -real -decreasing -index 0 $pairs] 0 9] {
      lassign $entry delay source load slack
      puts $report [format "  %8.1f %9s %9.1f  %s -> %s" $delay [share $delay] $slack \
        [get_full_name $source] [get_full_name $load]]
    }
  }
}

# ----------------------------------------------------------------------------
# Worst paths through the top's own gates
# ----------------------------------------------------------------------------
set owner_pins {}
foreach cell [get_cells _*_] {
  if {[is_owner_gate [get_full_name $cell]]} {
    lappend owner_pins {*}[get_pins -of_objects $cell -filter "direction == output"]
  }
}
set edge_pins {}
foreach cell [get_cells u_dft_edge.*] {
  lappend edge_pins {*}[get_pins -of_objects $cell -filter "direction == output"]
}
close $report

foreach {title pins} [list "owner compares" $owner_pins "edge select" $edge_pins] {
  foreach {corner delay} {WC max BC min} {
    set channel [open $report_path a]
    puts $channel ""
    puts $channel "Worst $delay path at $corner through the $title ([llength $pins] gate outputs)"
    close $channel
    if {[llength $pins]} {
      report_checks -through $pins -path_delay $delay -corner $corner -digits 1 >> $report_path
    }
  }
}

# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------
# The allowances of the nets between units are reported, not judged, because
# the slice's own paths are timed whole here.
set channel [open $report_path a]
puts $channel ""
if {[llength $faults]} {
  puts $channel "FAILED: [join $faults {, }]"
} else {
  puts $channel "PASSED: every net routed, no router violation, setup and hold met at every corner"
}
close $channel
if {[llength $faults]} {
  exit 1
}
