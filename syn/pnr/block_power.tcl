# Power of one laid-out block at the typical corner over one window, from one gate-level VCD
proc need {names} {
  foreach name $names {
    if {![info exists ::env($name)] || $::env($name) eq ""} {
      puts "block power: $name is not set"
      exit 1
    }
  }
}

need {BLOCK_PWR_LIBS BLOCK_PWR_ODB}

foreach lib $::env(BLOCK_PWR_LIBS) {
  read_liberty $lib
}
read_db $::env(BLOCK_PWR_ODB)

# Netlist of a stage without one, for the replay
if {[info exists ::env(BLOCK_PWR_WRITE_NETLIST)]} {
  write_verilog $::env(BLOCK_PWR_WRITE_NETLIST)
  exit 0
}

need {BLOCK_PWR_SDC BLOCK_PWR_PARASITICS BLOCK_PWR_VCD BLOCK_PWR_SCOPE BLOCK_PWR_OUT}
set out $::env(BLOCK_PWR_OUT)

# Extracted parasitics after routing, the platform's wire RC on the
# placement before it, or none before placement
read_sdc $::env(BLOCK_PWR_SDC)
set parasitics $::env(BLOCK_PWR_PARASITICS)
if {$parasitics eq "placement"} {
  source $::env(FLOW_HOME)/platforms/ihp-sg13g2/setRC.tcl
  estimate_parasitics -placement
} elseif {$parasitics ne "none"} {
  read_spef $parasitics
  set parasitics spef
}
set_propagated_clock [all_clocks]

# Activity, and how much of the netlist it reached
read_vcd -scope $::env(BLOCK_PWR_SCOPE) $::env(BLOCK_PWR_VCD)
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

set gate_power 0.0
set gates [get_cells -quiet -hierarchical -filter "ref_name =~ sg13g2_*lgcp*"]
foreach inst $gates {
  set gate_power [expr {$gate_power + [lindex [sta::instance_power $inst $scene] 3]}]
}

set summary [open $out.txt w]
puts $summary "corner typ_1p20V_25C"
puts $summary "parasitics $parasitics"
puts $summary "vcd_pins $annotated"
puts $summary "unannotated_pins $unannotated"
foreach group $groups {
  puts $summary "${group}_w [format %.4e [lindex $result [expr {4 * [lsearch $groups $group] + 3}]]]"
}
puts $summary "clock_gate_w [format %.4e $gate_power]"
close $summary
