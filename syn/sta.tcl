# Static timing of the synthesized netlist at the slow and fast corners
set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set out $::env(SYN_OUT)

define_corners slow fast
read_liberty -corner slow $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
foreach lib [glob $pdk/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib] {
  read_liberty -corner slow $lib
}
foreach lib [glob $pdk/sg13g2_sram/lib/RM_IHPSG13_*_fast_1p32V_m55C.lib] {
  read_liberty -corner fast $lib
}
set top al_top
if {[info exists ::env(SYN_TOP)]} {
  set top $::env(SYN_TOP)
}
read_verilog $out/netlist.v
link_design $top
read_sdc syn/al_top.sdc

report_checks -path_delay max -scenes slow -group_path_count 5 -format full > $out/setup_slow.rpt
report_checks -path_delay min -scenes fast -group_path_count 5 -format full > $out/hold_fast.rpt
set setup_slow [expr {1e9 * [sta::worst_slack_scene slow max]}]
set setup_fast [expr {1e9 * [sta::worst_slack_scene fast max]}]
set hold_slow [expr {1e9 * [sta::worst_slack_scene slow min]}]
set hold_fast [expr {1e9 * [sta::worst_slack_scene fast min]}]
set report [open $out/timing.rpt w]
puts $report "setup_slack_slow_ns [format %.3f $setup_slow]"
puts $report "setup_slack_fast_ns [format %.3f $setup_fast]"
puts $report "hold_slack_slow_ns [format %.3f $hold_slow]"
puts $report "hold_slack_fast_ns [format %.3f $hold_fast]"
close $report
exit
