# Pin channels of the macros, sized before macro placement

source [file join [file dirname [info script]] data_pins_only.tcl]

# We give every edge that carries signal pins a halo of one track of the layer
# above the pins for each pin on it, so each pin can turn onto its own track
# next to the macro. The register files have 154 to 212 pins in one column,
# which the 2 um default halo squeezed into a channel of 4 um between two
# macros. The other sides keep MACRO_PLACE_HALO.

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) base_x base_y

# Signal pins per edge of a master: left bottom right top
proc kap_pin_edges {master} {
  set width [$master getWidth]
  set height [$master getHeight]
  set counts {0 0 0 0}
  set layer ""
  foreach mterm [$master getMTerms] {
    if { [$mterm getSigType] ne "SIGNAL" } {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach shape [$mpin getGeometry] {
        set layer [$shape getTechLayer]
        set edges [list \
            [expr {[$shape xMin] <= 0}] \
            [expr {[$shape yMin] <= 0}] \
            [expr {[$shape xMax] >= $width}] \
            [expr {[$shape yMax] >= $height}]]
        for {set side 0} {$side < 4} {incr side} {
          if { [lindex $edges $side] } {
            lset counts $side [expr {[lindex $counts $side] + 1}]
          }
        }
        break
      }
    }
  }
  return [list $counts $layer]
}

set channels {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { ![string match BLOCK* [$master getType]] } {
    continue
  }
  lassign [kap_pin_edges $master] counts pin_layer
  set halo [list $base_x $base_y $base_x $base_y]
  if { $pin_layer ne "" } {
    set above [$tech findRoutingLayer [expr {[$pin_layer getRoutingLevel] + 1}]]
    set pitch [expr {double([$above getPitch]) / $dbu}]
    for {set side 0} {$side < 4} {incr side} {
      set channel [expr {[lindex $counts $side] * $pitch}]
      if { $channel > [lindex $halo $side] } {
        lset halo $side [format %.2f $channel]
      }
    }
  }
  set_macro_halo -macro_name [$inst getName] -halo $halo
  dict lappend channels "[$master getName] $halo" [$inst getName]
}

dict for {key names} $channels {
  puts "Macro halo (left bottom right top, um): [lindex $key 0] [lrange $key 1 end], [llength $names] instances"
}
