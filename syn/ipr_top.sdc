# 491.52 MHz, ASAP7 units are picoseconds
set clk_period 2035
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# ports other than the clock see a register on the far side
set in_ports [all_inputs -no_clocks]
set_input_delay  -clock clk -max 600 $in_ports
set_input_delay  -clock clk -min 50  $in_ports
set_output_delay -clock clk -max 600 [all_outputs]
set_output_delay -clock clk -min 50  [all_outputs]
