# ura_top at 64 MHz on the adapter clock

set clk_period 15.625
create_clock -name clk -period $clk_period [get_ports clk]

# The specification's assumption is that the logic outside the block uses at
# most 30% of the cycle at every port. The minimum is zero.
set io_max [expr {0.3 * $clk_period}]
set io_min 0.0

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# rst_n is asserted asynchronously but is assumed to be released in step with
# clk outside the block, so it keeps the input delays above and its recovery and
# removal checks.
