# Pamplona-VLC timing constraints for the layout of one unit, in picoseconds

# Find the shared port values. The flow reads a copy of this file from its
# results folder, so they are taken from the folder of the layout settings
# when they are not beside the file.
set constraints_dir [file dirname [info script]]
if {![file exists [file join $constraints_dir pvl_ports.sdc]]} {
  set constraints_dir $::env(DESIGN_DIR)
}
source [file join $constraints_dir pvl_ports.sdc]

# Time the ports against a flip-flop clock pin of the unit. The neighbouring
# register hangs on the same clock tree, so its clock arrives with the
# latency of the unit's own registers, not at the ideal edge of the port.
set clock_pin_names {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend clock_pin_names [get_full_name $pin]
}
set reference_pin [get_pins [lindex [lsort $clock_pin_names] 0]]

pvl_constrain_ports $::env(DESIGN_NAME) $reference_pin
