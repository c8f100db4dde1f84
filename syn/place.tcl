# Placement of the synthesized netlist and timing at the slow and fast corners
set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set platform $::env(FLOW_HOME)/platforms/ihp-sg13g2
set out $::env(SYN_OUT)
set top al_top
if {[info exists ::env(SYN_TOP)]} {
  set top $::env(SYN_TOP)
}

# Standard cells fill half of what the macros leave, and every macro keeps a
# 40 um channel for its pins, as in the platform's own macro halo.
set cell_utilization 0.5
set macro_halo 40.0
set core_margin 20.0

# A shelf stacked on another faces its pins to the back of the next one, so
# the two keep a channel of rows for the landing registers (syn/land.tcl).
# The channels are cell rows, so they come out of the cell area.
set landing_channel 30.0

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
set sta_recovery_removal_checks_enabled 1
read_sdc syn/al_top.sdc
source $platform/setRC.tcl
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

# Die size from cell and macro area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set macros {}
set cell_area 0.0
set macro_area 0.0
set macro_area_bare 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  if {[$master isBlock]} {
    lappend macros [list $inst $width $height]
    set macro_area [expr {$macro_area + ($width + $macro_halo) * ($height + $macro_halo)}]
    set macro_area_bare [expr {$macro_area_bare + $width * $height}]
  } else {
    set cell_area [expr {$cell_area + $width * $height}]
  }
}
set core_width [expr {max(150.0, sqrt($cell_area / $cell_utilization + $macro_area))}]
foreach entry $macros {
  set core_width [expr {max($core_width, [lindex $entry 1] + $macro_halo)}]
}

# Macro shelves, alternately from the bottom and the top edge so that every
# pin row (the macros have their pins on one long edge) faces the cells
set macros [lsort -real -decreasing -index 2 $macros]
set shelves {}
set shelf {}
set shelf_x 0.0
set shelf_height 0.0
foreach entry $macros {
  lassign $entry inst width height
  if {$shelf_x + $width + $macro_halo > $core_width && [llength $shelf] > 0} {
    lappend shelves [list $shelf_height $shelf]
    set shelf {}
    set shelf_x 0.0
    set shelf_height 0.0
  }
  lappend shelf [list $inst $shelf_x]
  set shelf_x [expr {$shelf_x + $width + $macro_halo}]
  set shelf_height [expr {max($shelf_height, $height + $macro_halo)}]
}
if {[llength $shelf] > 0} {
  lappend shelves [list $shelf_height $shelf]
}
set channels_height [expr {max(0, [llength $shelves] - 2) * $landing_channel}]
set shelves_height 0.0
foreach entry $shelves {
  set shelves_height [expr {$shelves_height + [lindex $entry 0]}]
}
set core_height [expr {$shelves_height + max(150.0 - $shelves_height, $channels_height, $cell_area / $cell_utilization / $core_width)}]
set die_width [expr {$core_width + 2 * $core_margin}]
set die_height [expr {$core_height + 2 * $core_margin}]
initialize_floorplan -site CoreSite \
  -die_area [list 0 0 $die_width $die_height] \
  -core_area [list $core_margin $core_margin [expr {$die_width - $core_margin}] [expr {$die_height - $core_margin}]]
source $platform/make_tracks.tcl

set bottom $core_margin
set top_edge [expr {$die_height - $core_margin}]
set index 0
foreach entry $shelves {
  lassign $entry shelf_height shelf
  if {$index >= 2 && $index % 2 == 0} {
    set bottom [expr {$bottom + $landing_channel}]
  } elseif {$index >= 2} {
    set top_edge [expr {$top_edge - $landing_channel}]
  }
  foreach placed $shelf {
    lassign $placed inst x
    set height [expr {double([[$inst getMaster] getHeight]) / $dbu}]
    set left [expr {round(($core_margin + $x + $macro_halo / 2) * $dbu)}]
    if {$index % 2 == 0} {
      $inst setOrient MX
      set y [expr {round(($bottom + $macro_halo / 2) * $dbu)}]
    } else {
      $inst setOrient R0
      set y [expr {round(($top_edge - $macro_halo / 2 - $height) * $dbu)}]
    }
    $inst setLocation $left $y
    $inst setPlacementStatus FIRM
  }
  if {$index % 2 == 0} {
    set bottom [expr {$bottom + $shelf_height}]
  } else {
    set top_edge [expr {$top_edge - $shelf_height}]
  }
  incr index
}
if {[llength $macros] > 0} {
  cut_rows -halo_width_x [expr {$macro_halo / 2}] -halo_width_y [expr {$macro_halo / 2}]
}
puts "floorplan [format %.0f $die_width] x [format %.0f $die_height] um, [llength $macros] macros"

# Global placement and electrical repair. Gain-based buffering goes first,
# because plain repair_design builds slow chains of the smallest buffer. The
# legalizer may move a cell far, because a buffer can land on a macro.
place_pins -hor_layers Metal3 -ver_layers Metal2
global_placement -density 0.6
source syn/land.tcl
repair_design -pre_placement -buffer_gain 4.0
estimate_parasitics -placement
repair_design
detailed_placement -max_displacement {2000 400}

# Setup repair by sizing and buffering only, the clock is never touched
estimate_parasitics -placement
report_checks -path_delay max -scenes slow -group_path_count 5 -fields {fanout} -format full > $out/setup_slow_placed.rpt
repair_timing -setup -skip_pin_swap -skip_gate_cloning -repair_tns 100
detailed_placement -max_displacement {2000 400}
estimate_parasitics -placement

# Reports, with hold and removal on the ideal clock and before any hold
# buffer, because hold repair needs the clock tree and belongs to make pnr
write_db $out/placed.odb
report_checks -path_delay max -scenes slow -group_path_count 5 -fields {fanout} -format full > $out/placed_setup_slow.rpt
report_checks -path_delay max -scenes fast -group_path_count 1 -fields {fanout} -format full > $out/placed_setup_fast.rpt
report_checks -path_delay min -scenes fast -group_path_count 5 -fields {fanout} -format full > $out/placed_hold_fast.rpt
source syn/slack.tcl
set clock_groups [clock_groups]
set report [open $out/placed_timing.rpt w]
foreach {key delay groups} [list setup max $clock_groups hold min $clock_groups \
  recovery max asynchronous removal min asynchronous] {
  foreach scene {slow fast} {
    puts $report "${key}_slack_${scene}_ns [worst_slack $scene $delay $groups]"
  }
}
set paths [find_timing_paths -from [all_registers] -to [all_registers] -path_delay max -scenes slow \
  -path_group $clock_groups -sort_by_slack]
if {[llength $paths] > 0} {
  puts $report "setup_slack_slow_reg_to_reg_ns [format %.3f [expr {1e9 * [[lindex $paths 0] slack]}]]"
}
close $report
set placed_cells 0
set placed_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    incr placed_cells
    set placed_area [expr {$placed_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  }
}
set report [open $out/placed.rpt w]
puts $report "placed_cells $placed_cells"
puts $report "macros [llength $macros]"
puts $report "macro_area_um2 [format %.0f $macro_area_bare]"
puts $report "placed_cell_area_um2 [format %.0f $placed_area]"
puts $report "die_um [format %.0f $die_width] [format %.0f $die_height]"
close $report
exit
