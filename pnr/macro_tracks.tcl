# Move each macro sideways, by at most half an M5 pitch, so that its pin column
# lies midway between two M5 tracks. The register files' M4 pins stand 24 nm
# from the macro's own M4 supply rails, and a pin centred on or near an M5
# track drew the router into a via on the pin whose M4 patch met the rail
# (204 violations in dba_share, none after this move).
set block [ord::get_db_block]
set grid [$block findTrackGrid [[ord::get_db_tech] findLayer M5]]
set tracks [$grid getGridX]
set origin [lindex $tracks 0]
set pitch [expr {[lindex $tracks 1] - $origin}]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # PIN COLUMN
  set pin_x ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      set box [$iterm getBBox]
      set pin_x [expr {([$box xMin] + [$box xMax]) / 2}]
      break
    }
  }
  if {$pin_x eq ""} {
    error "macro [$inst getName] has no signal pin"
  }

  # SHIFT
  set shift [expr {$pitch / 2 - ($pin_x - $origin) % $pitch}]
  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts "macro_tracks: [$inst getName] moved by $shift dbu"
}
