# Power of one laid-out unit at the typical corner, from one gate-level VCD
foreach name {PWR_LIBS PWR_ODB PWR_SDC PWR_SPEF PWR_VCD PWR_SCOPE PWR_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "power: $name is not set"
    exit 1
  }
}
set out $::env(PWR_OUT)

# Typical libraries and the unit's database
foreach lib $::env(PWR_LIBS) {
  read_liberty $lib
}
read_db $::env(PWR_ODB)

# Netlist of a stage before routing, for the replay
if {[info exists ::env(PWR_WRITE_NETLIST)]} {
  write_verilog $::env(PWR_WRITE_NETLIST)
  exit 0
}

# Extracted parasitics after routing, or the platform's wire RC on the
# placement before it (PWR_SPEF set to placement)
read_sdc $::env(PWR_SDC)
if {$::env(PWR_SPEF) eq "placement"} {
  source $::env(FLOW_HOME)/platforms/ihp-sg13g2/setRC.tcl
  estimate_parasitics -placement
} else {
  read_spef $::env(PWR_SPEF)
}
set_propagated_clock [all_clocks]

# Activity, and how much of the netlist it reached
read_vcd -scope $::env(PWR_SCOPE) $::env(PWR_VCD)
report_activity_annotation > $out.annotation
set annotated -1
set unannotated -1
set annotation [open $out.annotation]
foreach line [split [read $annotation] "\n"] {
  if {[regexp {^vcd\s+([0-9]+)} $line -> count]} {
    set annotated $count
  } elseif {[regexp {^unannotated\s+([0-9]+)} $line -> count]} {
    set unannotated $count
  }
}
close $annotation

report_power > $out.rpt

# Groups in the order design_power returns them, four figures each
set scene [sta::cmd_scene]
set groups {total sequential combinational clock macro pad}
set result [sta::design_power $scene]

# The platform's integrated clock gates, wherever report_power groups them
set gate_power 0.0
set gates [get_cells -quiet -hierarchical -filter "ref_name =~ sg13g2_*lgcp*"]
foreach inst $gates {
  set gate_power [expr {$gate_power + [lindex [sta::instance_power $inst $scene] 3]}]
}

set summary [open $out.txt w]
puts $summary "corner typ_1p20V_25C"
puts $summary "parasitics [expr {$::env(PWR_SPEF) eq "placement" ? "placement" : "spef"}]"
puts $summary "vcd_pins $annotated"
puts $summary "unannotated_pins $unannotated"
foreach group $groups {
  puts $summary "${group}_w [format %.4e [lindex $result [expr {4 * [lsearch $groups $group] + 3}]]]"
}
puts $summary "clock_gates [llength $gates]"
puts $summary "clock_gate_w [format %.4e $gate_power]"
close $summary
