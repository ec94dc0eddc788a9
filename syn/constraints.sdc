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
set data_inputs  [all_inputs -no_clocks]
set data_outputs [all_outputs]
set port_clock   [list -clock $clk_name -reference_pin $reference_pin]

set_input_delay  -max [expr {$clk_period * 0.30}] {*}$port_clock $data_inputs
set_input_delay  -min [expr {$clk_period * 0.05}] {*}$port_clock $data_inputs
set_output_delay -max [expr {$clk_period * 0.30}] {*}$port_clock $data_outputs
set_output_delay -min [expr {$clk_period * 0.05}] {*}$port_clock $data_outputs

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
