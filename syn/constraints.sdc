# =============================================================================
# constraints.sdc : clock and port timing of pdm_top
# =============================================================================

current_design pdm_top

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

set_input_delay  -max $io_delay -clock $clk_name [all_inputs -no_clocks]
set_input_delay  -min $io_min   -clock $clk_name [all_inputs -no_clocks]
set_output_delay -max $io_delay -clock $clk_name [all_outputs]
set_output_delay -min $io_min   -clock $clk_name [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
# rst_n reaches only the clear pins of the reset synchronizer, whose assertion
# is asynchronous by design and whose release is retimed by its two stages.
set_false_path -from [get_ports rst_n]
