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

# Hold sees a neighbouring unit's flop launching with the platform's fastest
# clock-to-Q (DFFHQNx1 at the fast corner, smallest slew and load, 32 ps) and
# no clock latency of its own, and capturing with no hold margin.
set in_min  32
set out_min 0

set_input_delay  -max $io_delay -clock $clk_name [all_inputs -no_clocks]
set_input_delay  -min $in_min   -clock $clk_name [all_inputs -no_clocks]
set_output_delay -max $io_delay -clock $clk_name [all_outputs]
set_output_delay -min $out_min  -clock $clk_name [all_outputs]

# rst_n of a unit is the output of the reset synchronizer in pdm_top, released
# on a clk edge, so its release is timed as recovery and removal at every
# asynchronous clear pin like any other input.
