# Macros of fakeregfile_128x64 whose edge pins lay nearly on an M5 track kept hundreds of router
# violations at those pins, and those with the pins between two tracks routed clean. Each macro is
# moved in x by under half a pitch so that the centre of its first signal pin lies midway between two
# M5 tracks.
set block [ord::get_db_block]
set grid [$block findTrackGrid [[ord::get_db_tech] findLayer M5]]
set tracks [$grid getGridX]
set origin [lindex $tracks 0]
set pitch [expr {[lindex $tracks 1] - $origin}]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set box [$iterm getBBox]
    set shift [expr {$pitch / 2 - (([$box xMin] + [$box xMax]) / 2 - $origin) % $pitch}]
    lassign [$inst getLocation] x y
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $shift}] $y
    $inst setPlacementStatus $status
    break
  }
}
