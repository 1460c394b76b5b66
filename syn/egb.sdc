set clock_period 2777
set input_max 700
set input_min 50
set output_max 700
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# reset release is synchronized inside the block; the reset tree is timed after placement
set_input_delay -max $input_max -clock clk [get_ports rst_n]
set_input_delay -min $input_min -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]
