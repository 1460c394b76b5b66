set clock_period 2777
set input_max 700
set input_min 50
set output_max 700
set output_min -50

# clock uncertainty
# Setup: 20 ps of period jitter of the clock source and 15 ps of skew between
# the clock roots of the units, which the port budgets take as balanced.
# Hold: the same 15 ps of skew, because jitter does not move the edge that
# launches and the edge that checks hold apart.
set setup_uncertainty 35
set hold_uncertainty 15

# port drive and load
# Inputs come from a small buffer of the neighbouring block, and outputs drive
# one buffer input (about 0.5 fF) over up to 25 um of wire (about 4.5 fF).
set drive_cell BUFx2_ASAP7_75t_R
set drive_pin Y
set port_load 5

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
# outputs hold 50 ps after the clock, as the layout's minimum delay gives them
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_driving_cell -lib_cell $drive_cell -pin $drive_pin [delete_from_list [all_inputs] [get_ports clk]]
set_load $port_load [all_outputs]

# reset release is synchronized inside the block; the reset tree is timed after placement
set_input_delay -max $input_max -clock clk [get_ports rst_n]
set_input_delay -min $input_min -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]
