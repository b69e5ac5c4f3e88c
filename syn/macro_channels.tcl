# Macro pin edges onto tracks, then a check of the pin channels

source [file join [file dirname [info script]] macro_pin_tracks.tcl]

# Every pin edge must keep the channel that macro_halos.tcl asked for, clear of
# other macros and inside the core. The placer may narrow a halo where it finds
# no room otherwise, and the router then meets the old congestion at the pins.
# The track alignment may take up to one track off a channel on each side.

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

set macros {}
foreach inst [$block getInsts] {
  if { [string match BLOCK* [[$inst getMaster] getType]] } {
    lappend macros $inst
  }
}

proc kap_overlaps {x0 y0 x1 y1 box} {
  expr {$x0 < [$box xMax] && $x1 > [$box xMin] && $y0 < [$box yMax] && $y1 > [$box yMin]}
}

set checked 0
set narrow {}
foreach inst $macros {
  set box [$inst getBBox]
  set counts {0 0 0 0}
  set pitch 0
  foreach iterm [$inst getITerms] {
    if { [$iterm getSigType] ne "SIGNAL" } {
      continue
    }
    set pin [$iterm getBBox]
    set edges [list \
        [expr {[$pin xMin] <= [$box xMin]}] \
        [expr {[$pin yMin] <= [$box yMin]}] \
        [expr {[$pin xMax] >= [$box xMax]}] \
        [expr {[$pin yMax] >= [$box yMax]}]]
    for {set side 0} {$side < 4} {incr side} {
      if { [lindex $edges $side] } {
        lset counts $side [expr {[lindex $counts $side] + 1}]
      }
    }
    if { $pitch == 0 } {
      set mpin [lindex [[$iterm getMTerm] getMPins] 0]
      set layer [[lindex [$mpin getGeometry] 0] getTechLayer]
      set pitch [[$tech findRoutingLayer [expr {[$layer getRoutingLevel] + 1}]] getPitch]
    }
  }

  for {set side 0} {$side < 4} {incr side} {
    set count [lindex $counts $side]
    if { $count == 0 } {
      continue
    }
    set width [expr {$count * $pitch - 2 * $pitch}]
    set x0 [$box xMin]
    set y0 [$box yMin]
    set x1 [$box xMax]
    set y1 [$box yMax]
    switch $side {
      0 { set x1 $x0; set x0 [expr {$x0 - $width}] }
      1 { set y1 $y0; set y0 [expr {$y0 - $width}] }
      2 { set x0 $x1; set x1 [expr {$x1 + $width}] }
      3 { set y0 $y1; set y1 [expr {$y1 + $width}] }
    }
    incr checked
    set blocked ""
    if { $x0 < [$core xMin] || $y0 < [$core yMin] || $x1 > [$core xMax] || $y1 > [$core yMax] } {
      set blocked "the core edge"
    }
    foreach other $macros {
      if { $other ne $inst && [kap_overlaps $x0 $y0 $x1 $y1 [$other getBBox]] } {
        set blocked [$other getName]
        break
      }
    }
    if { $blocked ne "" } {
      lappend narrow [format "%s side %s: %.2f um channel reaches %s" [$inst getName] \
          [lindex {left bottom right top} $side] [expr {double($width) / $dbu}] $blocked]
    }
  }
}

puts "Macro pin channels checked: $checked, narrower than asked: [llength $narrow]"
foreach line $narrow {
  puts "  $line"
}
if { [llength $narrow] > 0 } {
  error "macro pin channels narrower than their halos"
}
