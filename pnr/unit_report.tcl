# SUMMARY FILE
# One name and value a line, read by pnr/unit_table.py.
set summary [open $::env(REPORTS_DIR)/6_unit_summary.txt w]
set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]

# CELLS AND AREA
# Fillers, decaps and taps are left out, the clock tree and repair buffers are in.
set physical_only [find_physical_only_masters]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] in $physical_only || [$master getType] in {CORE_SPACER CORE_WELLTAP}
      || [string match DECAP* [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($microns * $microns)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($microns * $microns)}]
puts $summary "cells $cells"
puts $summary [format "area %.1f" $area]
puts $summary [format "utilization %.1f" [expr {100.0 * $area / $core_area}]]

# TIMING BY CORNER
# The timer returns seconds. The summary gives picoseconds, the library's unit, because a
# negative slack of some picoseconds printed in seconds reads as zero.
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set wns [expr {min(0.0, [sta::worst_slack_scene $scene $min_max])}]
    set tns [sta::total_negative_slack_scene_cmd $scene $min_max]
    puts $summary [format "%s_%s_wns %.2f" $corner $check [sta::time_sta_ui $wns]]
    puts $summary [format "%s_%s_tns %.2f" $corner $check [sta::time_sta_ui $tns]]
  }
}
report_checks -path_delay max -scenes [sta::find_scene WC] -group_path_count 5 \
  > $::env(REPORTS_DIR)/6_unit_setup.rpt
report_checks -path_delay min -scenes [sta::find_scene BC] -group_path_count 5 \
  > $::env(REPORTS_DIR)/6_unit_hold.rpt

# RESET RECOVERY
# The worst recovery and removal paths from rst_n, to show that they are timed.
report_checks -from [get_ports rst_n] -to [all_registers -async_pins] -path_delay min_max \
  > $::env(REPORTS_DIR)/6_unit_reset.rpt

# ROUTING
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "unrouted_nets $unrouted"
puts $summary "wiring_faults [check_wiring]"
drt::check_drc -output_file $::env(REPORTS_DIR)/6_unit_drc.rpt
close $summary
