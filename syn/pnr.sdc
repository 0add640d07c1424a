# =============================================================================
# pnr.sdc : clock and port timing of a unit laid out alone
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clk_name   clk
set clk_period 2500
set io_pct     0.2

create_clock -name $clk_name -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
set io_delay [expr {$clk_period * $io_pct}]

# A neighbouring unit's flops take their clock from the same tree as this
# unit's, so every port delay is counted from the clock arrival at one flop of
# this unit, the reference flop: the first clock pin, by name, of the unit's
# standard-cell flops. Before the clock tree is built that arrival is zero;
# after it, it is the reference flop's insertion delay at each corner, so an
# input path is no longer charged the unit's whole insertion delay for hold,
# and an output must reach the neighbour after that delay. The skew between
# the reference flop and a neighbour's flop is not modelled; it belongs to
# the clock tree of pdm_top, which is not laid out.
set ref_names {}
foreach ref_pin [all_registers -edge_triggered -clock_pins] {
  set ref_name [get_full_name $ref_pin]
  if {[string match */CLK $ref_name]} {
    lappend ref_names $ref_name
  }
}
if {[llength $ref_names] == 0} {
  error "pnr.sdc: no standard-cell flop clock pin for the port delays"
}
set ref_clk_pin [get_pins [lindex [lsort $ref_names] 0]]

# Hold sees a neighbouring unit's flop launching with the platform's fastest
# clock-to-Q (DFFHQNx1 at the fast corner, smallest slew and load, 32 ps)
# after the reference flop's clock arrival, and capturing with no hold margin.
set in_min  32
set out_min 0

set_input_delay  -max $io_delay -clock $clk_name -reference_pin $ref_clk_pin [all_inputs -no_clocks]
set_input_delay  -min $in_min   -clock $clk_name -reference_pin $ref_clk_pin [all_inputs -no_clocks]
set_output_delay -max $io_delay -clock $clk_name -reference_pin $ref_clk_pin [all_outputs]
set_output_delay -min $out_min  -clock $clk_name -reference_pin $ref_clk_pin [all_outputs]

# rst_n of a unit is the output of the reset synchronizer in pdm_top, released
# on a clk edge, so its release is timed as recovery and removal at every
# asynchronous clear pin like any other input.
