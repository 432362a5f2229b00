# One clock at 533 MHz, every other port timed against it

current_design $::env(DESIGN_NAME)

set clk_period 1876
set io_max [expr {0.3 * $clk_period}]
set io_min 0

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# rst_ni is an ordinary data input. In the whole block it feeds only the reset synchronizer,
# and in a unit it stands for that synchronizer's output.
set inputs [all_inputs -no_clocks]

# Inputs come from flops of neighbouring units on the same balanced clock tree, so their delays
# count from the clock at one of our own flops rather than from the ideal edge. This adds the
# tree's insertion delay to input paths in setup and takes it off in hold, as in the whole block.
set launch [lindex [all_registers -clock_pins] 0]
set_input_delay -clock clk_i -reference_pin $launch -max $io_max $inputs
set_input_delay -clock clk_i -reference_pin $launch -min $io_min $inputs
set_output_delay -clock clk_i -max $io_max [all_outputs]
set_output_delay -clock clk_i -min $io_min [all_outputs]
