# ============================================================================
# constraints.sdc : 333 MHz clock and boundary timing
# ============================================================================
# ASAP7 libraries are in picoseconds. The same file serves mbt_top (ports
# mbt_clk, mbt_rst_n) and every unit laid out alone (ports clk, rst_n).

set clk_name    core_clock
set clk_period  3000
set uncertainty 60

# The reset synchronizer, laid out alone, has rst_in_n in place of rst_n
if {[llength [get_ports -quiet mbt_clk]] > 0} {
  set clk_port [get_ports mbt_clk]
  set rst_port [get_ports mbt_rst_n]
} elseif {[llength [get_ports -quiet rst_in_n]] > 0} {
  set clk_port [get_ports clk]
  set rst_port [get_ports rst_in_n]
} else {
  set clk_port [get_ports clk]
  set rst_port [get_ports rst_n]
}
if {[llength $clk_port] != 1 || [llength $rst_port] != 1} {
  error "clock or reset port not found"
}

create_clock -name $clk_name -period $clk_period $clk_port
set_clock_uncertainty $uncertainty [get_clocks $clk_name]

# ----------------------------------------------------------------------------
# Clock insertion delay at the boundary
# ----------------------------------------------------------------------------
# The flops on the other side of every port hang on the same balanced clock
# tree as the design's own flops. Port delays are therefore taken from the
# clock pin of one register of the design rather than from the ideal edge,
# so that after CTS they include the propagated insertion delay of that
# corner. Any register serves because CTS balances them, and the clock
# uncertainty covers the skew between two trees. Before CTS the clock is
# ideal and the reference adds nothing.
set reference_names {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set name [get_full_name $pin]
  if {[string match */CLK $name]} {
    lappend reference_names $name
  }
}
if {[llength $reference_names] == 0} {
  error "no register clock pin for the port delay reference"
}
set reference_pin [get_pins [lindex [lsort $reference_names] 0]]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# Every unit port faces a port of another unit, so the two sides share one
# budget. The sender's maximum output delay is the period less the
# receiver's maximum input delay, and the uncertainty is taken on both sides.
# For hold the sender's minimum output delay is the uncertainty less the
# receiver's minimum input delay, so that the skew between two trees is
# counted once on a path across the boundary.
set input_max   [expr {$clk_period * 0.30}]
set input_min   $uncertainty
set output_max  [expr {$clk_period - $input_max}]
set output_min  [expr {$uncertainty - $input_min}]

set data_inputs  [all_inputs -no_clocks]
set data_outputs [all_outputs]
set port_clock   [list -clock $clk_name -reference_pin $reference_pin]

set_input_delay  -max $input_max  {*}$port_clock $data_inputs
set_input_delay  -min $input_min  {*}$port_clock $data_inputs
set_output_delay -max $output_max {*}$port_clock $data_outputs
set_output_delay -min $output_min {*}$port_clock $data_outputs

# Port drive and load. An input is driven as if by the output buffer of the
# sending unit, and an output drives 4 fF, about 20 um of wire and the input
# buffers of a few units.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 $data_outputs

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# At the top the reset port only feeds the two-flop reset synchronizer, whose
# release is asynchronous by design, so the port is a false path there and
# in the synchronizer's own layout. A unit's rst_n stands for the
# synchronizer output, so that recovery and removal are timed in the unit
# layout. The synchronized reset also leaves mbt_ing and mbt_glk as the
# ready of their stream inputs, a path from port to port. It therefore has
# a budget of its own, with the synchronizer delivering by 540 ps and every
# unit taking it at 600 ps.
set reset_input_max  600
set reset_output_max [expr {$clk_period - $reset_input_max}]

if {[get_name $rst_port] != "rst_n"} {
  set_false_path -from $rst_port
} else {
  set_input_delay -max $reset_input_max {*}$port_clock $rst_port
}
set reset_output [get_ports -quiet rst_out_n]
if {[llength $reset_output] > 0} {
  set_output_delay -max $reset_output_max {*}$port_clock $reset_output
}

# ----------------------------------------------------------------------------
# ECG trigger input
# ----------------------------------------------------------------------------
# The R-wave trigger is asynchronous to the clock and enters the first flop
# of a two-flop synchronizer, so no timing is required of it.
set trigger_port [get_ports -quiet mbt_ecg_trigger]
if {[llength $trigger_port] > 0} {
  set_false_path -from $trigger_port
}
