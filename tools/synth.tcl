# Synthesis for ASAP7, RVT cells at the slow corner, RAMs on the platform macros

if {[llength $argv] < 8 || [llength $argv] > 9} {
  error "usage: synth.tcl OUT_DIR RUN TOP SDC FILE_LISTS PARAMETERS KEEP EFFORT \[STAGES_DIR\]\
    (FILE_LISTS, PARAMETERS as NAME=VALUE and the kept modules are lists)"
}
lassign $argv out_dir run top sdc file_lists parameters keep effort stages_dir

if {![info exists env(FLOW_HOME)] || $env(FLOW_HOME) eq ""} {
  error "FLOW_HOME is not set: the ASAP7 platform is found through it"
}
set lib_dir [file join $env(FLOW_HOME) platforms asap7 lib NLDM]

# Standard cells first, so their picoseconds set the time unit
set cell_libs {}
foreach group {SIMPLE AO OA INVBUF SEQ} {
  set found [glob -nocomplain [file join $lib_dir asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib*]]
  if {[llength $found] != 1} {
    error "expected one slow-corner RVT library for $group in $lib_dir, found [llength $found]"
  }
  lappend cell_libs [lindex $found 0]
}
set macro_libs [lsort [glob -nocomplain [file join $lib_dir fakeram*.lib] \
    [file join $lib_dir fakeregfile*.lib]]]
if {[llength $macro_libs] == 0} {
  error "no fakeram or fakeregfile Liberty files in $lib_dir"
}
read_liberty {*}$cell_libs
read_liberty {*}$macro_libs

# Cells the platform keeps out of synthesis
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}

# File lists
set sources {}
set includes {}
set defines {KAP_ASAP7_MACROS}

proc add_list {path} {
  global sources includes defines
  if {![file readable $path]} {
    error "file list $path cannot be read"
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  regsub -all -line {(//|#).*$} $text "" text
  set words [regexp -all -inline {\S+} $text]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      incr i
      add_list [lindex $words $i]
    } elseif {[string match +incdir+* $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne "" && [lsearch -exact $includes $dir] < 0} {
          lappend includes $dir
        }
      }
    } elseif {[string match +define+* $word]} {
      foreach name [lrange [split $word +] 2 end] {
        if {$name ne "" && [lsearch -exact $defines $name] < 0} {
          lappend defines $name
        }
      }
    } elseif {[string index $word 0] eq "-" || [string index $word 0] eq "+"} {
      error "$path: option $word is not understood"
    } elseif {[lsearch -exact $sources $word] < 0} {
      if {![file readable $word]} {
        error "$path: source $word cannot be read"
      }
      lappend sources $word
    }
  }
}

foreach list $file_lists {
  add_list $list
}

# The macros' own simulation models must not stand in for their Liberty cells
foreach source $sources {
  if {[regexp {^fake(ram|regfile)} [file tail $source]]} {
    error "$source is a simulation model of a macro"
  }
}

set read_words [list -top $top]
foreach dir $includes {
  lappend read_words -include $dir
}
foreach name $defines {
  lappend read_words -define $name
}
foreach parameter $parameters {
  lappend read_words -parameter $parameter
}
read_rtl {*}$read_words {*}$sources

# Kept modules that the sources do not declare yet are left out
set declared {}
foreach source $sources {
  set channel [open $source r]
  set text [read $channel]
  close $channel
  lappend declared {*}[regexp -all -inline -line {^\s*module\s+\w+} $text]
}
set kept {}
foreach module $keep {
  if {[lsearch -regexp $declared "module\\s+$module\$"] >= 0} {
    lappend kept $module
  } else {
    puts "synth: $module is not in the sources, so it is not kept"
  }
}
if {[llength $kept] > 0} {
  set_keep_hierarchy {*}$kept
}
set_thread_count 2

read_sdc $sdc
if {[llength [all_clocks]] == 0} {
  error "$sdc creates no clock"
}

# The inner stages guide the equivalence check and leave the netlist as it is
if {$stages_dir ne ""} {
  file delete -force $stages_dir
  synthesize -effort $effort -stages $stages_dir
} else {
  synthesize -effort $effort
}

file mkdir $out_dir
set base [file join $out_dir $run]
write_netlist $base.v
report_results > $base.results
report_cell_usage > $base.cells
report_memories > $base.memories
report_checks -path_count 1000000 -format end > $base.ends

# Cells and area per kept instance; the rest counts as the top's own
proc unit_of {cell_name} {
  set slash [string first / $cell_name]
  if {$slash > 0} {
    return [string range $cell_name 0 [expr {$slash - 1}]]
  }
  return "(top)"
}

set area_total 0.0
set cells_total 0
set macros_total 0
array set unit_cells {}
array set unit_area {}
foreach cell [get_cells -hierarchical *] {
  set unit [unit_of [get_full_name $cell]]
  set area [get_property $cell area]
  if {$area eq ""} {
    set area 0.0
  }
  if {![info exists unit_cells($unit)]} {
    set unit_cells($unit) 0
    set unit_area($unit) 0.0
  }
  incr unit_cells($unit)
  set unit_area($unit) [expr {$unit_area($unit) + $area}]
  incr cells_total
  set area_total [expr {$area_total + $area}]
  if {[get_property $cell is_macro]} {
    incr macros_total
  }
}

# Worst endpoint per instance, from the list of all endpoints
proc parse_ends {path} {
  set channel [open $path r]
  set rows {}
  while {[gets $channel line] >= 0} {
    if {[regexp {^Endpoint (\S+), slack (\S+)(, from (\S+))?} $line -> end slack -> start]} {
      lappend rows [list $end $slack $start]
    }
  }
  close $channel
  return $rows
}

# The list of all endpoints comes worst first: keep the first few of each
# instance and count those that fail
set paths_per_unit 3
array set unit_ends {}
array set unit_failing {}
foreach row [parse_ends $base.ends] {
  lassign $row end slack start
  set unit [unit_of [file dirname $end]]
  if {![info exists unit_ends($unit)]} {
    set unit_ends($unit) {}
    set unit_failing($unit) 0
  }
  if {[llength $unit_ends($unit)] < $paths_per_unit} {
    lappend unit_ends($unit) $row
  }
  if {$slack < 0} {
    incr unit_failing($unit)
  }
}

# Worst path per launching clock. A path that ends on the other clock is a FIFO
# crossing, timed against its maximum delay rather than a clock edge.
set clock_rows {}
foreach clock [all_clocks] {
  set clock_name [get_full_name $clock]
  report_checks -from $clock -path_count 1 -format end > $base.clock
  set rows [parse_ends $base.clock]
  if {[llength $rows] == 0} {
    lappend clock_rows [list $clock_name [get_property $clock period] none "" ""]
  } else {
    lassign [lindex $rows 0] end slack start
    lappend clock_rows [list $clock_name [get_property $clock period] $slack $start $end]
  }
}
file delete $base.clock

# Full paths of those endpoints, with their depth in cells between registers
set paths_channel [open $base.paths w]
foreach unit [lsort [array names unit_ends]] {
  set rows {}
  foreach row $unit_ends($unit) {
    set end [lindex $row 0]
    report_checks -to $end > $base.path
    set channel [open $base.path r]
    set text [read $channel]
    close $channel
    set depth 0
    foreach line [split $text \n] {
      if {[regexp { -> \S+ \(} $line] && ![regexp {/(CLK|clk|rclk|wclk) -> } $line]} {
        incr depth
      }
    }
    lappend rows [linsert $row end $depth]
    puts $paths_channel "== $unit"
    puts -nonewline $paths_channel $text
    puts $paths_channel ""
  }
  set unit_ends($unit) $rows
}
close $paths_channel
file delete $base.path

# Summary
set channel [open $base.summary w]
set overrides [expr {[llength $parameters] ? " ([join $parameters {, }])" : ""}]
puts $channel "Run $run: top $top$overrides, constraints $sdc"
puts $channel [format "Netlist: %d cells (%d macros), area %.1f um2" $cells_total $macros_total $area_total]
puts $channel ""
puts $channel [format "%-12s %9s %12s  %s" clock period worst_slack "start -> end"]
foreach row $clock_rows {
  lassign $row clock_name period slack start end
  puts $channel [format "%-12s %9s %12s  %s -> %s" $clock_name $period $slack $start $end]
}
set missed {}
foreach row $clock_rows {
  lassign $row clock_name period slack start end
  if {[string is double -strict $slack] && $slack < 0} {
    lappend missed "$clock_name $slack ps"
  }
}
if {[llength $missed] > 0} {
  puts $channel "Timing missed: [join $missed {, }]"
} else {
  puts $channel "Timing met: every clock"
}
puts $channel ""
puts $channel [format "%-14s %8s %10s %12s %8s" instance cells area worst_slack failing]
foreach unit [lsort [array names unit_cells]] {
  if {[info exists unit_ends($unit)]} {
    set slack [lindex $unit_ends($unit) 0 1]
    set failing $unit_failing($unit)
  } else {
    set slack none
    set failing 0
  }
  puts $channel [format "%-14s %8d %10.1f %12s %8d" $unit $unit_cells($unit) \
      $unit_area($unit) $slack $failing]
}
puts $channel ""
puts $channel [format "%-14s %12s %6s  %s" instance slack depth "start -> end"]
foreach unit [lsort [array names unit_ends]] {
  foreach row $unit_ends($unit) {
    lassign $row end slack start depth
    puts $channel [format "%-14s %12s %6s  %s -> %s" $unit $slack $depth $start $end]
  }
}
close $channel
