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

set_input_delay  $io_delay -clock $clk_name [all_inputs -no_clocks]
set_output_delay $io_delay -clock $clk_name [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
# rst_n of a unit is the output of the reset synchronizer in pdm_top, whose
# assertion is asynchronous by design and whose release is retimed by its two
# stages, so the port carries no timed edge.
set_false_path -from [get_ports rst_n]
