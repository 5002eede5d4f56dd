# Move each macro sideways, by at most half an M5 pitch, so that its pin column
# lies midway between two M5 tracks. The register files' M4 pins stand 24 nm
# from the macro's own M4 supply rails, and a pin centred on or near an M5
# track drew the router into a via on the pin whose M4 patch met the rail
# (204 violations in dba_share, none after this move).
set block [ord::get_db_block]
set m5 [[ord::get_db_tech] findLayer M5]
set grid [$block findTrackGrid $m5]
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

  # M5 BLOCKAGE OVER THE PIN COLUMN
  # Keep M5 off the two tracks beside the pin column, so that every pin is
  # left on M4 and taken up to M5 further out. In the whole top the router
  # still dropped vias on some pins and stretched their M4 patch inwards onto
  # the rails to meet the minimum area. With its pins centred on M5 tracks,
  # dba_share ended with 582 violations without this blockage and none with it.
  set pin_x [expr {$pin_x + $shift}]
  set reach [expr {3 * $pitch / 4}]
  set box [$inst getBBox]
  odb::dbObstruction_create $block $m5 [expr {$pin_x - $reach}] [$box yMin] \
    [expr {$pin_x + $reach}] [$box yMax]
}
