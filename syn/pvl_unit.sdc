# Pamplona-VLC timing constraints for the layout of one unit, in picoseconds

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

# Leave the hold of unit inputs to the full layout. A unit input is driven by
# a register of the neighbouring unit on the same clock tree, which a unit
# layout lacks, so its hold check against an ideal launch edge would only
# spend the hold buffers that the register paths need.
set_false_path -hold -from $data_inputs
