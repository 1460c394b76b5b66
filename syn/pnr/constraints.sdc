set clk_period 2777
set input_max 700
set input_min 50
set output_max 700
set output_min 50

create_clock -name clk -period $clk_period [get_ports clk]

# the reset is an ordinary timed input here, checked for recovery and removal
set inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
