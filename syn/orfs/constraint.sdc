# One clock at 533 MHz, every other port timed against it

current_design $::env(DESIGN_NAME)

set clk_period 1876
set io_max [expr {0.3 * $clk_period}]
set io_min 0

# An input is driven by a flop of a neighbouring unit on the same balanced clock tree, so it
# cannot change before that flop's clock insertion delay and clock-to-Q. We take 100 ps, the
# insertion delay of the smallest unit's tree at the fast corner (65 to 75 ps) plus clock-to-Q.
set input_min 100

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# rst_ni is an ordinary data input. In the whole block it feeds only the reset synchronizer,
# and in a unit it stands for that synchronizer's output.
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk_i -max $io_max $inputs
set_input_delay -clock clk_i -min $input_min $inputs
set_output_delay -clock clk_i -max $io_max [all_outputs]
set_output_delay -clock clk_i -min $io_min [all_outputs]
