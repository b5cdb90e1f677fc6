# Pamplona-VLC port values, in picoseconds and femtofarads as the ASAP7 libraries are

set clock_period 1875

# Keep hold uncertainty apart from setup. Hold compares the launch and the
# capture of one clock edge, so period jitter, which most of the 50 ps of
# setup covers, drops out. The 20 ps left cover clock tree variation that
# the fast corner does not derate.
set setup_uncertainty 50
set hold_uncertainty  20

# A port faces a register of the neighbouring unit on the same clock. The
# earliest input change is that register's clock-to-output at the fast
# corner (32 ps for DFFHQNx1 at the smallest slew and load, taken as 30), and
# the earliest output change must come after that register's hold time at the
# fast corner (6 ps at most in the Liberty table, taken as 10).
set input_max   375
set input_min    30
set output_max  375
set output_min  -10

# An input is driven by the buffer that ends a wire from the neighbouring
# unit. An output drives such a wire across the block: 87,000 um2 of cells
# at 40% utilization give a core 466 um on a side, which at the 0.173 fF/um
# of the platform's signal wires holds 81 fF, and a D pin adds 0.5 fF.
set port_driving_cell BUFx2_ASAP7_75t_R
set port_driving_pin  Y
set port_load         81

# Read the budgets of ports with logic on both sides of a unit boundary
source [file join [file dirname [info script]] pvl_port_splits.sdc]

# Set the clock, the port delays, the drive and the load of a design. A unit
# takes the budgets of its split ports in place of the register-facing
# values. Port delays count from the clock at reference_pin, or from the
# ideal edge where it is empty.
proc pvl_constrain_ports {design reference_pin} {
  global clock_period setup_uncertainty hold_uncertainty
  global input_max input_min output_max output_min
  global port_driving_cell port_driving_pin port_load port_splits

  create_clock -name clk -period $clock_period [get_ports clk]
  set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
  set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

  set reference {}
  if {$reference_pin ne ""} {
    set reference [list -reference_pin $reference_pin]
  }

  # Apply the register-facing values to every data port
  set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
  set_input_delay  -clock clk {*}$reference -max $input_max $data_inputs
  set_input_delay  -clock clk {*}$reference -min $input_min $data_inputs
  set_output_delay -clock clk {*}$reference -max $output_max [all_outputs]
  set_output_delay -clock clk {*}$reference -min $output_min [all_outputs]
  set_driving_cell -lib_cell $port_driving_cell -pin $port_driving_pin $data_inputs
  set_load -pin_load $port_load [all_outputs]

  # Replace the latest change of each split port
  if {![dict exists $port_splits $design]} {
    return
  }
  dict for {name budget} [dict get $port_splits $design] {
    set ports [get_ports -quiet $name]
    if {[llength $ports] == 0} {
      set ports [get_ports -quiet "$name\\\[*\\\]"]
    }
    if {[llength $ports] == 0} {
      error "pvl_ports.sdc: $design has no port $name of the split budgets"
    }
    dict for {kind value} $budget {
      if {$kind eq "input_max"} {
        set_input_delay -clock clk {*}$reference -max $value $ports
      } else {
        set_output_delay -clock clk {*}$reference -max $value $ports
      }
    }
  }
}
