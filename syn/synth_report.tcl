source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# No reset tree exists before placement, so the unbuffered reset nets are
# left out here and timed in the layout instead. Paths from the reset port
# are cut and recovery and removal checks are switched off. The arcs of the
# reset synchronizer are disabled, because the slew of its unbuffered net
# would otherwise spread into every gate that also takes the reset as data.
set_false_path -from [get_ports rst_n]
set sta_recovery_removal_checks_enabled 0
set reset_cells [get_cells -quiet *reset_sync*]
if {[llength $reset_cells] > 0} {
  set_disable_timing $reset_cells
}

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set top $::env(DESIGN_NAME)

# UNIT OF AN INSTANCE
# A unit is kept as one level of hierarchy and named u_<unit> by its
# parent, so the innermost such level in the path gives the unit.
set units {}
if {[info exists ::env(LST_SYNTH_UNITS)]} {
  set units $::env(LST_SYNTH_UNITS)
}

# Returns the unit and the path of its instance
proc unit_of {name} {
  global units top
  set unit $top
  set instance $top
  set path {}
  foreach level [lrange [split [string map {\\ {}} $name] /] 0 end-1] {
    lappend path $level
    set leaf [lindex [split $level .] end]
    regsub {\[[0-9]+\]$} $leaf {} leaf
    if {[regexp {^u_(.+)$} $leaf -> candidate] && $candidate in $units} {
      set unit $candidate
      set instance [join $path /]
    }
  }
  return [list $unit $instance]
}

proc get_or {values key default} {
  if {[dict exists $values $key]} {
    return [dict get $values $key]
  }
  return $default
}

# SIZE
set cells [dict create]
set macros [dict create]
set area [dict create]
set instances [dict create]

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  lassign [unit_of [$inst getName]] unit instance
  dict incr cells $unit
  dict set instances $unit $instance 1
  if {[$master isBlock]} {
    dict incr macros $unit
  }
  set cell_area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  dict set area $unit [expr {[get_or $area $unit 0.0] + $cell_area}]
}

# TIMING
# Setup slack per endpoint, taken at the slow corner, which always holds the
# worst setup slack of the two.
set report $::env(REPORTS_DIR)/lst_synth_timing.rpt
set setup_wc [sta::worst_slack -max -corner WC]
set tns_wc [sta::total_negative_slack -max -corner WC]
set failing [sta::endpoint_violation_count max]

set worst [dict create]
set worst_pin [dict create]
set unit_failing [dict create]
foreach pin [sta::endpoints] {
  set slack [get_property $pin slack_max]
  if {$slack eq "" || $slack > 1e20} {
    continue
  }
  set unit [lindex [unit_of [get_full_name [$pin instance]]] 0]
  if {![dict exists $worst $unit] || $slack < [dict get $worst $unit]} {
    dict set worst $unit $slack
    dict set worst_pin $unit $pin
  }
  if {$slack < 0} {
    dict incr unit_failing $unit
  }
}

set handle [open $report w]
puts $handle "Worst setup path of each unit at the WC corner\n"
close $handle
dict for {unit pin} $worst_pin {
  report_checks -path_delay max -corner WC -to $pin -fields {fanout cap slew} -digits 1 >> $report
}

proc slack_text {value} {
  if {$value eq "" || $value > 1e20} {
    return "no paths"
  }
  return [format "%.1f ps" $value]
}

# One line per unit, in the order of the hit path, then the rest
set order [concat $units $top]
dict for {unit count} $cells {
  if {$unit ni $order} {
    lappend order $unit
  }
}
foreach unit $order {
  if {![dict exists $cells $unit]} {
    continue
  }
  set count [dict size [dict get $instances $unit]]
  puts [format "synth unit %-8s x%-2d cells %7d (macros %2d), area %9.1f um2, setup WC %s, failing endpoints %d" \
    $unit $count [dict get $cells $unit] [get_or $macros $unit 0] [dict get $area $unit] \
    [slack_text [get_or $worst $unit ""]] [get_or $unit_failing $unit 0]]
}

set total_cells 0
set total_macros 0
set total_area 0.0
dict for {unit count} $cells {
  incr total_cells $count
  incr total_macros [get_or $macros $unit 0]
  set total_area [expr {$total_area + [dict get $area $unit]}]
}
puts [format "synth %s: cells %d (macros %d), area %.1f um2, setup WC %s, tns WC %.1f ps, failing endpoints %d, paths in %s" \
  $top $total_cells $total_macros $total_area [slack_text $setup_wc] $tns_wc $failing \
  [file normalize $report]]
