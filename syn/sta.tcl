# Timing of the synthesized netlist before placement, per unit and in total
set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set platform $::env(FLOW_HOME)/platforms/ihp-sg13g2
set out $::env(SYN_OUT)
set top al_top
if {[info exists ::env(SYN_TOP)]} {
  set top $::env(SYN_TOP)
}

# Libraries and netlist
define_corners slow fast
read_liberty -corner slow $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
foreach lib [glob $pdk/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib] {
  read_liberty -corner slow $lib
}
foreach lib [glob $pdk/sg13g2_sram/lib/RM_IHPSG13_*_fast_1p32V_m55C.lib] {
  read_liberty -corner fast $lib
}
read_lef $platform/lef/sg13g2_tech.lef
read_lef $platform/lef/sg13g2_stdcell.lef
foreach lef [glob $pdk/sg13g2_sram/lef/RM_IHPSG13_*.lef] {
  read_lef $lef
}
read_verilog $out/netlist.v
link_design $top
read_sdc syn/al_top.sdc

# Data pins only. The synchronized reset reaches every flop as one unbuffered
# net before placement, so its recovery and removal checks would only show the
# missing buffer tree. The placed run (SYN_PLACE=1) and make pnr time them
# after the reset is buffered.
set sta_recovery_removal_checks_enabled 0

# Units of al_top by instance, or the one unit given
if {$top eq "al_top"} {
  set units {u_enc al_enc u_gcm al_gcm u_frg al_frg u_sad al_sad u_ras al_ras u_dec al_dec
    u_csr al_pwr_csr}
} else {
  set units {}
}

# Cells, macros and area by unit from the LEF sizes, with what sits in al_top
# itself (reset synchronizer, tie cells) on a row of its own
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set names [dict create]
foreach {inst unit} $units {
  dict set names $inst $unit
}
set rows [concat [dict values $names] $top]
foreach row $rows {
  foreach key {cells macros cell_area macro_area} {
    dict set figures $row $key 0
  }
}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set prefix [lindex [split [$inst getName] /] 0]
  set row [expr {[dict exists $names $prefix] ? [dict get $names $prefix] : $top}]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  set kind [expr {[$master isBlock] ? "macro" : "cell"}]
  dict set figures $row ${kind}s [expr {[dict get $figures $row ${kind}s] + 1}]
  dict set figures $row ${kind}_area [expr {[dict get $figures $row ${kind}_area] + $area}]
}

# Fanout trees on the data nets. Synthesis leaves a register that feeds 180
# loads on its smallest flop, which alone costs 8 ns at the slow corner, so
# gain-based buffering goes in before the netlist is timed. The nets into the
# asynchronous resets (and the tie cells of flops without reset) are left as
# they are.
set_dont_touch [get_nets -of_objects [get_pins -hierarchical */RESET_B]]
set cells_before [llength [get_cells *]]
repair_design -pre_placement
set buffers [expr {[llength [get_cells *]] - $cells_before}]

# Worst setup slack of the paths that end in each unit, and of all paths
proc worst_setup {scene endpoints} {
  if {$endpoints eq "all"} {
    set paths [find_timing_paths -path_delay max -scenes $scene]
  } else {
    set paths [find_timing_paths -path_delay max -scenes $scene -to $endpoints]
  }
  if {[llength $paths] == 0} {
    return "-"
  }
  return [format %.3f [expr {1e9 * [[lindex $paths 0] slack]}]]
}

# The al_top row holds the paths that end at its output ports
set report [open $out/timing.rpt w]
set line "%-11s %8d %6d %14.0f %15.0f %14s %14s"
puts $report [format "%-11s %8s %6s %14s %15s %14s %14s" unit cells macros cell_area_um2 \
  macro_area_um2 setup_slow_ns setup_fast_ns]
set totals {cells 0 macros 0 cell_area 0.0 macro_area 0.0}
foreach row $rows {
  if {$row ne $top} {
    set endpoints [get_cells [lindex $units [expr {[lsearch -exact $units $row] - 1}]]/*]
  } elseif {$units ne {}} {
    set endpoints [all_outputs]
  } else {
    set endpoints all
  }
  set figure [dict get $figures $row]
  puts $report [format $line $row [dict get $figure cells] [dict get $figure macros] \
    [dict get $figure cell_area] [dict get $figure macro_area] \
    [worst_setup slow $endpoints] [worst_setup fast $endpoints]]
  foreach key {cells macros cell_area macro_area} {
    dict set totals $key [expr {[dict get $totals $key] + [dict get $figure $key]}]
  }
}
puts $report [format $line total [dict get $totals cells] [dict get $totals macros] \
  [dict get $totals cell_area] [dict get $totals macro_area] \
  [worst_setup slow all] [worst_setup fast all]]
puts $report "buffers $buffers"
close $report

# Worst paths, one per endpoint, for a failing run
report_checks -path_delay max -scenes slow -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout} -format full > $out/setup_slow.rpt
report_checks -path_delay max -scenes fast -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout} -format full > $out/setup_fast.rpt
