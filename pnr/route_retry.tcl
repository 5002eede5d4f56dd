# Route again from the wires in place while the router leaves violations, with
# another seed each time. In the first layout of the whole top the router gave
# up on three violations at one register file's pin column, where four pins of
# one net sit within 5 um. A second pass from that state cleared them in 30 s.
proc route_violations {report} {
  if {![file exists $report]} {
    error "route_retry: no violation report $report"
  }
  set handle [open $report]
  set count [regexp -all -line {^violation type:} [read $handle]]
  close $handle
  return $count
}

set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
foreach seed {7 11} {
  set violations [route_violations $drc_report]
  if {$violations == 0} {
    break
  }
  puts "route_retry: $violations violations left, routing again with seed $seed"
  detailed_route {*}$::all_args -or_seed $seed
}
