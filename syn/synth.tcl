# Synthesis of al_top onto IHP SG13G2 with the SRAM macros as black boxes
set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set out $::env(SYN_OUT)
set stdlib $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set top al_top
set files rtl/all.f
if {[info exists ::env(SYN_TOP)]} {
  set top $::env(SYN_TOP)
  set files $::env(SYN_FILES)
}

yosys read_liberty -lib $stdlib
foreach lib [glob $pdk/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib] {
  yosys read_liberty -lib $lib
}

# The units of al_top keep their boundaries, so that cells, area and slack
# can be given per unit, and everything below a unit is flattened. read_slang
# flattens on its own unless told to keep the hierarchy.
if {$top eq "al_top"} {
  yosys read_slang -DSYNTHESIS -Irtl/include -f $files --top $top --keep-hierarchy
  yosys hierarchy -check -top $top
  yosys setattr -set keep_hierarchy 1 al_top/u_enc al_top/u_gcm al_top/u_frg al_top/u_sad \
    al_top/u_ras al_top/u_dec al_top/u_csr
} else {
  yosys read_slang -DSYNTHESIS -Irtl/include -f $files --top $top
  yosys hierarchy -check -top $top
}
yosys synth -top $top -flatten -run begin:fine
yosys memory_map
yosys opt -full
# Kogge-Stone carry trees, because the default adders come out of abc as
# ripple chains of twice the delay
yosys techmap -map +/techmap.v -map +/choices/kogge-stone.v
yosys opt -fast
yosys dfflegalize -cell {$_DFF_PN0_} 01 -cell {$_DFF_PN1_} 01 -cell {$_DFF_P_} 01
yosys dfflibmap -liberty $stdlib -dont_use sg13g2_dfrbp_2
# al_kex maps with the stock flow's abc script, because the default
# delay-driven mapping of its 64x64 multiplier runs for more than an hour
set abc_dont_use {-dont_use sg13g2_lgcp_1 -dont_use sg13g2_sighold -dont_use sg13g2_slgcp_1}
set abc_mode default
if {[info exists ::env(SYN_ABC)]} {
  set abc_mode $::env(SYN_ABC)
} elseif {$top eq "al_kex"} {
  set abc_mode stock
}
if {$abc_mode eq "stock"} {
  yosys abc -script $::env(FLOW_HOME)/scripts/abc_speed.script -D 12500 -liberty $stdlib {*}$abc_dont_use
} else {
  yosys abc -D 12500 -liberty $stdlib {*}$abc_dont_use
}
yosys opt_clean -purge
yosys hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
yosys setundef -zero
yosys splitnets -ports $top
yosys opt_clean -purge
yosys tee -o $out/cells.rpt stat -liberty $stdlib
yosys write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
