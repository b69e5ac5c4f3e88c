# Macro pin edges on the tracks of the layer above

# The register files have their M4 pins in one column at the macro edge, each
# 24 nm wide. Where an M5 track crosses that column inside the edge, the router
# drops its via onto the pin there, and the via's M4 pad reaches past the pin
# into the macro's supply rails and blockage. We slide each macro whose pins
# sit on one edge by less than half a track, so that the edge lies on a track
# and the pad ends within the pin.

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set core [$block getCoreArea]
set moved 0
set kept 0

foreach inst [$block getInsts] {
  if { ![string match BLOCK* [[$inst getMaster] getType]] } {
    continue
  }
  set inst_box [$inst getBBox]

  # Edge that holds every signal pin
  set pin_layer ""
  set left 1
  set right 1
  foreach iterm [$inst getITerms] {
    if { ![string equal [$iterm getSigType] SIGNAL] } {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach shape [$mpin getGeometry] {
        set layer [$shape getTechLayer]
        if { $pin_layer eq "" } {
          set pin_layer $layer
        } elseif { $layer ne $pin_layer } {
          set left 0
          set right 0
        }
      }
    }
    set pin_box [$iterm getBBox]
    if { [$pin_box xMin] != [$inst_box xMin] } {
      set left 0
    }
    if { [$pin_box xMax] != [$inst_box xMax] } {
      set right 0
    }
  }
  if { $pin_layer eq "" || $left == $right } {
    continue
  }
  if { ![string equal [$pin_layer getDirection] HORIZONTAL] } {
    continue
  }
  set edge [expr {$left ? [$inst_box xMin] : [$inst_box xMax]}]

  # Nearest track of the routing layer above
  set upper [$tech findRoutingLayer [expr {[$pin_layer getRoutingLevel] + 1}]]
  set grid [$block findTrackGrid $upper]
  if { $grid eq "NULL" } {
    continue
  }
  set best ""
  foreach track [$grid getGridX] {
    set shift [expr {$track - $edge}]
    if { $best eq "" || abs($shift) < abs($best) } {
      set best $shift
    }
    if { $track > $edge } {
      break
    }
  }
  if { $best eq "" || $best == 0 } {
    continue
  }
  if { [$inst_box xMin] + $best < [$core xMin] || [$inst_box xMax] + $best > [$core xMax] } {
    incr kept
    continue
  }

  set location [$inst getLocation]
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {[lindex $location 0] + $best}] [lindex $location 1]
  $inst setPlacementStatus $status
  incr moved
}

puts "Macro pin edges moved onto tracks: $moved, left off the tracks at the core edge: $kept"
