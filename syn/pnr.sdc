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
set io_min   0

# A neighbouring unit's flop can launch at zero delay and capture with no
# hold margin, so hold is checked against a zero minimum at every port.
set_input_delay  -max $io_delay -clock $clk_name [all_inputs -no_clocks]
set_input_delay  -min $io_min   -clock $clk_name [all_inputs -no_clocks]
set_output_delay -max $io_delay -clock $clk_name [all_outputs]
set_output_delay -min $io_min   -clock $clk_name [all_outputs]

# rst_n of a unit is the output of the reset synchronizer in pdm_top, released
# on a clk edge, so its release is timed as recovery and removal at every
# asynchronous clear pin like any other input.
