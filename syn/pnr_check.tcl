source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]

# SIZE
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set drc 0
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set handle [open $drc_file r]
  foreach line [split [read $handle] "\n"] {
    if {[string match "*violation type:*" $line]} {
      incr drc
    }
  }
  close $handle
} else {
  puts "no router DRC report at $drc_file"
  set drc -1
}

# TIMING
set report $::env(REPORTS_DIR)/lst_pnr_timing.rpt
set slack [dict create]
foreach corner {WC BC} {
  dict set slack $corner setup [sta::worst_slack -max -corner $corner]
  dict set slack $corner hold [sta::worst_slack -min -corner $corner]
}
report_checks -path_delay max -corner WC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report
report_checks -path_delay min -corner BC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 >> $report

set pass [expr {$unrouted == 0 && $drc == 0}]
foreach corner {WC BC} {
  foreach check {setup hold} {
    if {[dict get $slack $corner $check] < 0} {
      set pass 0
    }
  }
}

proc slack_text {value} {
  if {$value > 1e20} {
    return "none"
  }
  return [format "%.1f" $value]
}

puts [format "pnr %s: cells %d, area %.1f um2, setup WC %s BC %s ps, hold WC %s BC %s ps, DRC %d, unrouted %d: %s" \
  $::env(DESIGN_NAME) $cells $area \
  [slack_text [dict get $slack WC setup]] [slack_text [dict get $slack BC setup]] \
  [slack_text [dict get $slack WC hold]] [slack_text [dict get $slack BC hold]] \
  $drc $unrouted [expr {$pass ? "PASS" : "FAIL"}]]
if {!$pass} {
  exit 1
}
