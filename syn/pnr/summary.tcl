# Figures of a finished layout, read back from the flow's final database
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set physical_only [find_physical_only_masters]

# Cells and macros
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[lsearch -exact $physical_only [$master getName]] < 0} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set die [$block getDieArea]

# Signal nets with two or more pins, and those with wires
set nets 0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] != "NULL"} {
    incr routed
  }
}

# Router DRC report, one "violation type" line per violation
set drc 0
set drc_file [open $::env(REPORTS_DIR)/5_route_drc.rpt]
foreach line [split [read $drc_file] "\n"] {
  if {[string match "*violation type*" $line]} {
    incr drc
  }
}
close $drc_file

# Worst slack of the clocked checks, or of recovery and removal alone
source [file join [file dirname [info script]] .. slack.tcl]
set clock_groups [clock_groups]

# Worst paths for a failing run
set paths $::env(REPORTS_DIR)/pnr_paths.rpt
report_checks -path_delay max -scenes slow -group_path_count 5 -fields {fanout} > $paths
report_checks -path_delay min -scenes fast -group_path_count 5 -fields {fanout} >> $paths
report_checks -path_delay min -scenes slow -path_group asynchronous -fields {fanout} >> $paths

set summary [open $::env(REPORTS_DIR)/pnr_summary.txt w]
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary "cell_area_um2 [format %.0f $cell_area]"
puts $summary "macro_area_um2 [format %.0f $macro_area]"
puts $summary "die_um [format %.0f [expr {double([$die dx]) / $dbu}]] [format %.0f [expr {double([$die dy]) / $dbu}]]"
puts $summary "nets $nets"
puts $summary "routed_nets $routed"
puts $summary "drc $drc"
foreach scene {slow fast} {
  foreach {key delay groups} [list setup max $clock_groups hold min $clock_groups \
    recovery max asynchronous removal min asynchronous] {
    puts $summary "${key}_${scene}_ns [worst_slack $scene $delay $groups]"
  }
}
close $summary
