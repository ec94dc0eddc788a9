# ============================================================================
# constraints.sdc : 333 MHz clock and boundary timing
# ============================================================================
# ASAP7 libraries are in picoseconds. The same file serves mbt_top (ports
# mbt_clk, mbt_rst_n) and every unit laid out alone (ports clk, rst_n).

set clk_name   core_clock
set clk_period 3000

if {[llength [get_ports -quiet mbt_clk]] > 0} {
  set clk_port [get_ports mbt_clk]
  set rst_port [get_ports mbt_rst_n]
} else {
  set clk_port [get_ports clk]
  set rst_port [get_ports rst_n]
}

create_clock -name $clk_name -period $clk_period $clk_port
set_clock_uncertainty 60 [get_clocks $clk_name]

# ----------------------------------------------------------------------------
# Clock insertion delay at the boundary
# ----------------------------------------------------------------------------
# The flops that drive and load the ports sit on a clock tree of the same
# depth as this one (registers near 190 ps, RAM macros near 350 ps). They are
# modelled by a virtual clock whose source latency spans that range, so that
# hold is checked against a launch from the shallow end and setup against a
# launch from the deep end. Source latency is used because a virtual clock's
# network latency is dropped once the clocks are propagated after CTS.
set io_clk_name    io_clock
set tree_delay_min 190
set tree_delay_max 350
set tree_delay_est 270

create_clock -name $io_clk_name -period $clk_period
set_clock_uncertainty 60 [get_clocks $io_clk_name]
set_clock_latency -source -min $tree_delay_min [get_clocks $io_clk_name]
set_clock_latency -source -max $tree_delay_max [get_clocks $io_clk_name]

# Ideal tree estimate before CTS, replaced by the propagated tree after it
set_clock_latency $tree_delay_est [get_clocks $clk_name]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
set data_inputs  [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay  -max [expr {$clk_period * 0.30}] -clock $io_clk_name $data_inputs
set_input_delay  -min [expr {$clk_period * 0.05}] -clock $io_clk_name $data_inputs
set_output_delay -max [expr {$clk_period * 0.30}] -clock $io_clk_name $data_outputs
set_output_delay -min [expr {$clk_period * 0.05}] -clock $io_clk_name $data_outputs

# ----------------------------------------------------------------------------
# Reset input
# ----------------------------------------------------------------------------
# At the top the reset port only feeds the two-flop reset synchronizer, whose
# release is asynchronous by design, so the port is a false path there. A
# unit's rst_n stands for the synchronizer output and keeps its port delays,
# so that recovery and removal are timed in the unit layout.
if {[get_name $rst_port] == "mbt_rst_n"} {
  set_false_path -from $rst_port
}
