# Sign-off figures per corner, read by layout_report.py

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Timing, in the Liberty time unit (ps)
foreach corner {WC BC} {
  puts $report "setup_wns_$corner [worst_slack -max -corner $corner]"
  puts $report "setup_tns_$corner [total_negative_slack -max -corner $corner]"
  puts $report "hold_wns_$corner [worst_slack -min -corner $corner]"
  puts $report "hold_tns_$corner [total_negative_slack -min -corner $corner]"
}

# Outline, in um
puts $report "die_area [ord::get_die_area]"
puts $report "core_area [ord::get_core_area]"

# Instances by kind. Fillers, taps and other physical-only cells are counted apart.
set block [ord::get_db_block]
set cells 0
set macros 0
set physical 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] * [$master getHeight]}]
  switch -glob -- [$master getType] {
    BLOCK* {
      incr macros
      set macro_area [expr {$macro_area + $area}]
    }
    CORE_SPACER - CORE_WELLTAP - ENDCAP* {
      incr physical
    }
    default {
      if {[string match -nocase DECAP* [$master getName]]} {
        incr physical
      } else {
        incr cells
        set cell_area [expr {$cell_area + $area}]
      }
    }
  }
}
set dbu [$block getDbUnitsPerMicron]
puts $report "standard_cells $cells"
puts $report "macros $macros"
puts $report "physical_cells $physical"
puts $report "cell_area [expr {$cell_area / $dbu / $dbu}]"
puts $report "macro_area [expr {$macro_area / $dbu / $dbu}]"

# Nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"

# Utilization: standard cells and macros over the core, fillers and taps left out
lassign [ord::get_core_area] core_x0 core_y0 core_x1 core_y1
set core_area [expr {($core_x1 - $core_x0) * ($core_y1 - $core_y0)}]
puts $report "utilization [expr {100.0 * ($cell_area + $macro_area) / $dbu / $dbu / $core_area}]"
close $report
