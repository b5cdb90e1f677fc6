# Sign-off figures of a routed unit, run by laypnr after the flow's final report

set report_file $::env(REPORTS_DIR)/signoff.rpt
set handle [open $report_file w]
puts $handle "signoff: design $::env(DESIGN_NAME)"
close $handle

# Report the worst path of each corner and check, one corner at a time
foreach corner {WC BC} {
  foreach delay {max min} {
    set handle [open $report_file a]
    puts $handle "signoff: section corner $corner delay $delay"
    close $handle
    report_checks -corner $corner -path_delay $delay -group_path_count 1 -format end >> $report_file
  }
}

# Report the worst hold path from the input ports at each corner
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
foreach corner {WC BC} {
  set handle [open $report_file a]
  puts $handle "signoff: section corner $corner delay min inputs"
  close $handle
  report_checks -corner $corner -path_delay min -from $data_inputs -group_path_count 1 -format end >> $report_file
}

# Count wiring faults (opens, dead ends) by metal
set faults [check_wiring]
set handle [open $report_file a]
puts $handle "signoff: section wiring"
puts $handle "signoff: wiring faults $faults"
puts $handle "signoff: end"
close $handle
