# Alliston-IPsec timing constraints, one 80 MHz clock
create_clock -name clk -period 12.5 [get_ports clk]
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]

# On-chip variation of the clock tree. The PDK has no OCV tables, so we take
# the usual flat 5% on clock cells and wires: the late branch of a check runs
# 5% slow and the early branch 5% fast, and reconvergence pessimism removal
# gives back the part of the tree that launch and capture share. A hold check
# between two flops whose branches part at the root of a 3.24 ns gated tree
# thus loses about 0.32 ns, and two flops behind one clock gate lose little.
# Source jitter cancels in a hold check, so the 0.05 ns of hold uncertainty
# is only a floor for flops on one branch, where the derate takes nothing.
set_timing_derate -early 0.95 -clock
set_timing_derate -late 1.05 -clock

set data_inputs [all_inputs -no_clocks]

# Port budgets: 40% of the period outside the block at most, 0.5 ns at least
set_input_delay -max 5.0 -clock clk $data_inputs
set_input_delay -min 0.5 -clock clk $data_inputs
set_output_delay -max 5.0 -clock clk [all_outputs]
set_output_delay -min 0.5 -clock clk [all_outputs]

# The chip reset is asynchronous into the reset synchronizer alone, so only
# those two flops are exempt. A unit laid out alone has no synchronizer: its
# rst_n is the synchronized reset from a flop, and keeps the port delays
# above for its recovery and removal checks.
set reset_sync [get_cells -quiet -hierarchical *u_rst_sync*]
if {[llength $reset_sync] > 0} {
  set_false_path -from [get_ports rst_n] -to $reset_sync
}

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 $data_inputs
