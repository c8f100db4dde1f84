# Combinational paths from input to output ports of one unit, failing on any
set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set top $::env(SYN_TOP)
set files $::env(SYN_FILES)
set out $::env(SYN_OUT)

yosys read_liberty -lib $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
foreach lib [glob $pdk/sg13g2_sram/lib/RM_IHPSG13_*_typ_1p20V_25C.lib] {
  yosys read_liberty -lib $lib
}
yosys read_slang -DSYNTHESIS -Irtl/include -f $files --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean
yosys memory
yosys opt -fast
yosys techmap
yosys opt -fast

# Cut every register, latch, macro and clock gate, so that only
# combinational logic joins the ports, then split internal buses to bits
yosys delete t:\$_*DFF* t:\$_*LATCH* t:\$_SR_* t:sg13g2_* t:RM_IHPSG13_*
yosys opt_clean
yosys splitnets

proc select_list {expression} {
  global out
  set file $out/io_paths.sel
  yosys tee -q -o $file select -list {*}$expression
  set handle [open $file]
  set names {}
  foreach line [split [read $handle] "\n"] {
    set name [lindex [split [string trim $line] /] end]
    if {$name ne ""} {
      lappend names [regsub {\[.*} $name {}]
    }
  }
  close $handle
  file delete $file
  return [lsort -unique $names]
}

# Outputs reached from any data input, then the inputs behind each
set inputs "i:* w:clk %d w:rst_n %d"
set reached [select_list "$inputs %co* o:* %i"]
set report [open $out/io_paths.rpt w]
set failed 0
foreach output $reached {
  foreach input [select_list "w:$output %ci* $inputs %i"] {
    incr failed
    puts $report "fail $input -> $output"
  }
}
puts $report "io_paths_failing $failed"
close $report
if {$failed > 0} {
  error "$top: $failed combinational input to output paths"
}
