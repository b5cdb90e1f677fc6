# Pamplona-VLC timing constraints, in picoseconds as the ASAP7 libraries are

set clock_period 1875
set input_max  375
set input_min  50
set output_max 375
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay  -clock clk -max $input_max $data_inputs
set_input_delay  -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
