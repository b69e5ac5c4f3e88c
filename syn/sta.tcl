# Second timing of a synthesized netlist in OpenSTA, slow corner, ideal clocks, no wires

foreach name {FLOW_HOME STA_NETLIST STA_TOP STA_SDC} {
  if {![info exists env($name)] || $env($name) eq ""} {
    puts "sta.tcl: $name is not set"
    exit 1
  }
}

set lib_dir [file join $env(FLOW_HOME) platforms asap7 lib NLDM]
foreach group {SIMPLE AO OA INVBUF SEQ} {
  set found [glob -nocomplain [file join $lib_dir asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib*]]
  if {[llength $found] != 1} {
    puts "sta.tcl: expected one slow-corner RVT library for $group"
    exit 1
  }
  read_liberty [lindex $found 0]
}
foreach lib [lsort [glob [file join $lib_dir fakeram*.lib] [file join $lib_dir fakeregfile*.lib]]] {
  read_liberty $lib
}

read_verilog $env(STA_NETLIST)
link_design $env(STA_TOP)
read_sdc $env(STA_SDC)

# Setup and hold per clock. The synchronized resets get their buffer trees only
# in layout, so the asynchronous group (recovery and removal) is not judged here.
foreach clock [all_clocks] {
  set name [get_name $clock]
  puts "== $name"
  report_checks -path_group $name -path_delay max -group_path_count 3 -format end
  report_checks -path_group $name -path_delay min -group_path_count 3 -format end
  report_checks -path_group $name -path_delay max
}
exit 0
