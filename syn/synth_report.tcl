source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# No reset tree exists before placement, so the unbuffered reset net is
# left out here and timed in the layout instead.
set_false_path -from [get_ports rst_n]

# SIZE
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}

# TIMING
set report $::env(REPORTS_DIR)/lst_synth_timing.rpt
report_checks -path_delay max -corner WC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report
set setup_wc [sta::worst_slack -max -corner WC]
set tns_wc [sta::total_negative_slack -max -corner WC]
set failing [sta::endpoint_violation_count max]

# A design without register or port paths reports no slack
if {$setup_wc > 1e20} {
  set setup_text "no paths"
} else {
  set setup_text [format "%.1f ps" $setup_wc]
}
puts [format "synth %s: cells %d (macros %d), area %.1f um2, setup WC %s, tns WC %.1f ps, failing endpoints %d, paths in %s" \
  $::env(DESIGN_NAME) $cells $macros $area $setup_text $tns_wc $failing [file normalize $report]]
