# Macros of fakeregfile_128x64 whose edge pins lay nearly on an M5 track, or across an M3 track, kept about
# a hundred router violations each at those pins, and those with the pins midway between two M5 tracks and
# between two M3 tracks routed clean. Each macro is moved in x by the smallest step that puts its first
# signal pin so.
set block [ord::get_db_block]
set tech [ord::get_db_tech]

proc track_grid {block tech layer} {
  set tracks [[$block findTrackGrid [$tech findLayer $layer]] getGridX]
  set origin [lindex $tracks 0]
  return [list $origin [expr {[lindex $tracks 1] - $origin}]]
}

lassign [track_grid $block $tech M5] m5_origin m5_pitch
lassign [track_grid $block $tech M3] m3_origin m3_pitch

# pin midway between M5 tracks and clear of every M3 track
proc pin_fits {low high shift m5_origin m5_pitch m3_origin m3_pitch} {
  set centre [expr {($low + $high) / 2 + $shift}]
  if {($centre - $m5_origin) % $m5_pitch != $m5_pitch / 2} {
    return 0
  }
  set below [expr {($low + $shift - $m3_origin) % $m3_pitch}]
  return [expr {$below > 0 && $below + ($high - $low) < $m3_pitch}]
}

set span [expr {$m5_pitch * $m3_pitch}]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set box [$iterm getBBox]
    set best ""
    for {set step 0} {$step < $span} {incr step} {
      foreach shift [list $step [expr {-$step}]] {
        if {[pin_fits [$box xMin] [$box xMax] $shift $m5_origin $m5_pitch $m3_origin $m3_pitch]} {
          set best $shift
          break
        }
      }
      if {$best ne ""} {
        break
      }
    }
    if {$best eq ""} {
      error "macro_offset: no position of [$inst getName] puts its pin between the tracks"
    }
    lassign [$inst getLocation] x y
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $best}] $y
    $inst setPlacementStatus $status
    break
  }
}
