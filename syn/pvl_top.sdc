# Pamplona-VLC timing constraints of the block, in picoseconds

source [file join [file dirname [info script]] pvl_ports.sdc]

# Time the ports from the ideal edge. Synthesis, the equivalence check and
# the netlist simulation have no clock tree, so the ideal edge is the clock
# at every register. A unit synthesized alone takes its split budgets.
pvl_constrain_ports [get_name [current_design]] ""
