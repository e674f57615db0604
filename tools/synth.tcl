# ============================================================================
# synth.tcl : gatesyn synthesis of one top with timing reports
# ============================================================================
# Settings come from the environment, as tools/flow.mk sets them.

proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  if {$default eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $default
}

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------
# Reads +incdir+ lines and source paths, both relative to the list's folder.
proc read_file_list {list_path} {
  set base [file dirname [file normalize $list_path]]
  set include_dirs {}
  set sources {}
  set channel [open $list_path r]
  foreach line [split [read $channel] "\n"] {
    regsub {(//|#).*$} $line "" line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^\+incdir\+(.+?)\+?$} $line -> dir]} {
      lappend include_dirs [file join $base $dir]
    } else {
      lappend sources [file join $base $line]
    }
  }
  close $channel
  return [list $include_dirs $sources]
}

set top         [setting SYNTH_TOP]
set file_list   [setting SYNTH_FILELIST]
set sdc_file    [setting SYNTH_SDC]
set out_dir     [setting SYNTH_OUT]
set libs        [setting SYNTH_LIBS]
set dont_use    [setting SYNTH_DONT_USE "-"]
set defines     [setting SYNTH_DEFINES "-"]
set parameters  [setting SYNTH_PARAMS "-"]
set stages_dir  [setting SYNTH_STAGES "-"]
set threads     [setting SYNTH_THREADS 4]
set path_count  [setting SYNTH_PATHS 20]
set keep        [setting SYNTH_KEEP "-"]

file mkdir $out_dir

# ----------------------------------------------------------------------------
# Libraries and design
# ----------------------------------------------------------------------------
# The first library sets the time unit, so the standard cells come before
# the macros.
read_liberty {*}$libs
if {$dont_use ne "-"} {
  set_dont_use $dont_use
}

lassign [read_file_list $file_list] include_dirs sources
set rtl_options [list -top $top]
foreach dir $include_dirs {
  lappend rtl_options -include $dir
}
if {$defines ne "-"} {
  foreach define $defines {
    lappend rtl_options -define $define
  }
}
if {$parameters ne "-"} {
  foreach parameter $parameters {
    lappend rtl_options -parameter $parameter
  }
}

# Kept modules hold their ports, and the netlist is still written flat with
# every cell named under its module, so a layout of the whole top can tell
# each module's cells from the top's own logic.
if {$keep ne "-"} {
  set_keep_hierarchy -ports {*}$keep
}
read_rtl {*}$rtl_options $sources

set_thread_count $threads
set_memory_limit 4096
set_design_rules -same_polarity -no_loops

set ::env(SDC_PRE_PLACE) 1
read_sdc -read_dir [file dirname [file normalize $sdc_file]] $sdc_file

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
# Stages guide the equivalence check and are written only when asked for.
if {$stages_dir eq "-"} {
  synthesize
} else {
  synthesize -stages $stages_dir
}

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
report_results                             > [file join $out_dir results.txt]
report_estimate -path_count 4              > [file join $out_dir estimate.txt]
report_cell_usage                          > [file join $out_dir cells.txt]
report_checks -path_count $path_count      > [file join $out_dir paths.txt]
report_checks -path_count 200 -format end  > [file join $out_dir endpoints.txt]

# Worst endpoint of each unit, by the first level of the flop's name
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  set unit [lindex [split $name "."] 0]
  if {$unit eq $name} {
    set unit "(top)"
  }
  set slack [get_property $pin slack_max]
  if {![info exists worst($unit)] || $slack < [lindex $worst($unit) 0]} {
    set worst($unit) [list $slack $name]
  }
}
set channel [open [file join $out_dir units.txt] w]
puts $channel [format "%-12s %10s  %s" unit slack endpoint]
foreach unit [lsort [array names worst]] {
  lassign $worst($unit) slack name
  puts $channel [format "%-12s %10.1f  %s" $unit $slack $name]
}
close $channel

if {$keep eq "-"} {
  write_netlist [file join $out_dir $top.v]
} else {
  write_netlist -flat -paths [file join $out_dir $top.v]
}
