# =============================================================================
# macro_snap.tcl
# Sets register-file pin edges between the vertical tracks
# =============================================================================

# The register files carry their pins on M4 along one edge, every third
# track. Where an M5 or M3 track falls near the pin centres, vias onto the
# pins crowd the macro's own supply ends and the router leaves hundreds of
# spacing violations there. Each macro is moved along x by less than 0.1 um
# so that its pin centres sit midway between two M5 tracks and as near
# midway between M3 tracks as that allows. y is left alone, since the pins
# are already on the M4 tracks.

proc track_step {block layer_name} {
  set layer [[ord::get_db_tech] findLayer $layer_name]
  set grid  [[$block findTrackGrid $layer] getGridX]
  set start [lindex $grid 0]
  return [list $start [expr {[lindex $grid 1] - $start}]]
}

proc track_offset {x start pitch} {
  set phase [expr {($x - $start) % $pitch}]
  return [expr {abs($phase - $pitch / 2.0)}]
}

set block [ord::get_db_block]
set core  [$block getCoreArea]
lassign [track_step $block M5] upper_start upper_pitch
lassign [track_step $block M3] lower_start lower_pitch

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Centre of one signal pin
  set pin_x ""
  foreach iterm [$inst getITerms] {
    if {[$iterm isInputSignal] || [$iterm isOutputSignal]} {
      set pin_box [$iterm getBBox]
      set pin_x   [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
      break
    }
  }
  if {$pin_x eq ""} {
    continue
  }

  # Candidate shifts on the M5 midpoint, best M3 phase first
  set phase [expr {($pin_x - $upper_start) % $upper_pitch}]
  set base  [expr {$upper_pitch / 2 - $phase}]
  set box   [$inst getBBox]
  set best  ""
  foreach step {0 -1 1 -2 2} {
    set shift [expr {$base + $step * $upper_pitch}]
    if {[$box xMin] + $shift < [$core xMin] || [$box xMax] + $shift > [$core xMax]} {
      continue
    }
    set cost [track_offset [expr {$pin_x + $shift}] $lower_start $lower_pitch]
    if {$best eq "" || $cost < [lindex $best 1]} {
      set best [list $shift $cost]
    }
  }
  if {$best eq "" || [lindex $best 0] == 0} {
    continue
  }

  set shift  [lindex $best 0]
  set status [$inst getPlacementStatus]
  lassign [$inst getLocation] x y
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts "macro_snap: [$inst getName] moved $shift dbu"
}
