# Pamplona-VLC timing constraints for the layout of one unit, in picoseconds

set clock_period 1875
set input_max  375
set output_max 375

# A unit port faces a register of the neighbouring unit on the same clock.
# The earliest input change is that register's clock-to-output at the fast
# corner (32 ps for DFFHQNx1 at the smallest slew and load, taken as 30), and
# the earliest output change must come after that register's hold time at the
# fast corner (6 ps at most in the Liberty table, taken as 10).
set input_min   30
set output_min -10

create_clock -name clk -period $clock_period [get_ports clk]

# Keep hold uncertainty apart from setup. Hold compares the launch and the
# capture of one clock edge, so period jitter, which most of the 50 ps of
# setup covers, drops out. The 20 ps left cover clock tree variation that
# the fast corner does not derate.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Time the ports against a flip-flop clock pin of the unit. The neighbouring
# register hangs on the same clock tree, so its clock arrives with the
# latency of the unit's own registers, not at the ideal edge of the port.
set clock_pin_names {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend clock_pin_names [get_full_name $pin]
}
set reference_pin [get_pins [lindex [lsort $clock_pin_names] 0]]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay  -clock clk -reference_pin $reference_pin -max $input_max $data_inputs
set_input_delay  -clock clk -reference_pin $reference_pin -min $input_min $data_inputs
set_output_delay -clock clk -reference_pin $reference_pin -max $output_max [all_outputs]
set_output_delay -clock clk -reference_pin $reference_pin -min $output_min [all_outputs]
