# Synthesis with per-unit timing and area

# Read the key=value words
set usage {top=T files=LIST.f sdc=FILE out=DIR libs="A.lib .." [param=NAME=VALUE] [threads=N] [units=0|1] [keep="NET|ALIAS .."] [hier="MODULE .."] [keep_registers=0|1] [stages=DIR]}
array set opt {param "" threads 1 units 1 keep "" hier "" keep_registers 0 stages ""}
foreach word $argv {
  set split_at [string first = $word]
  if {$split_at < 1} {
    error "synth.tcl: expected key=value, got '$word'"
  }
  set opt([string range $word 0 [expr {$split_at - 1}]]) [string range $word [expr {$split_at + 1}] end]
}
foreach key {top files sdc out libs} {
  if {![info exists opt($key)]} {
    error "synth.tcl: missing $key=, expected $usage"
  }
}
set top $opt(top)
set out $opt(out)
file mkdir $out
puts "synth: $top $opt(param) into $out"

# Read the file list
set list_dir [file dirname $opt(files)]
set sources {}
set includes [list $list_dir]
set handle [open $opt(files)]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match //* $line] || [string match #* $line]} {
    continue
  }
  if {[string match +incdir+* $line]} {
    foreach dir [split [string range $line 8 end] +] {
      if {$dir ne ""} {
        lappend includes [file normalize [file join $list_dir $dir]]
      }
    }
    continue
  }
  lappend sources [file normalize [file join $list_dir $line]]
}
close $handle

# List the instances of a module's file as instance and module pairs
proc file_instances {file} {
  set handle [open $file]
  set text [read $handle]
  close $handle
  set pairs {}
  set module ""
  foreach line [split $text "\n"] {
    if {[regexp {^\s*(pvl_\w+)\s*(#|u_\w+\s*\()} $line -> name]} {
      set module $name
    }
    if {$module ne "" && [regexp {(u_\w+)\s*\($} [string trim $line] -> instance]} {
      lappend pairs $instance $module
      set module ""
    }
  }
  return $pairs
}

# Find the file of a module in the source list
proc module_file {sources module} {
  foreach source $sources {
    if {[file rootname [file tail $source]] eq $module} {
      return $source
    }
  }
  return ""
}

# Find the units instantiated in the top. A block of the top that holds no
# always or assign statement only wires units, so its units are taken instead.
set units {}
set blocks {}
if {$opt(units)} {
  set top_file [module_file $sources $top]
  if {$top_file ne ""} {
    foreach {instance module} [file_instances $top_file] {
      set module_source [module_file $sources $module]
      set wiring 0
      if {$module_source ne ""} {
        set handle [open $module_source]
        set text [read $handle]
        close $handle
        set wiring [expr {![regexp -line {^\s*(always|assign)\M} $text]}]
      }
      if {$wiring} {
        lappend blocks $instance
        foreach {inner inner_module} [file_instances $module_source] {
          lappend units $instance/$inner $inner_module
        }
      } else {
        lappend units $instance $module
      }
    }
  }
}

# Libraries, rules and design
# The first Liberty file sets the units of time, so the macros come last.
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $opt(libs)
set_thread_count $opt(threads)
set_design_rules -same_polarity
set_reset_inputs rst_n
if {[llength $units] > 0} {
  set_keep_hierarchy {*}[lsort -unique [dict values $units]]
}

# Keep constant registers and registers equal to others, for a checker that reads them whole
if {$opt(keep_registers)} {
  puts "synth: keeping constant and equal registers"
  set_keep_registers
}

# Keep the modules that a bound checker needs, with the ports of the text
if {$opt(hier) ne ""} {
  puts "synth: keeping modules $opt(hier)"
  set_keep_hierarchy -ports {*}$opt(hier)
}
set read_options [list -top $top]
foreach dir $includes {
  lappend read_options -include $dir
}
if {$opt(param) ne ""} {
  lappend read_options -parameter $opt(param)
}
read_rtl {*}$read_options {*}$sources
read_sdc $opt(sdc)

# Keep the nets that a bound checker reads, each by the first of its names
# that elaboration left. A net inside a kept module is named INSTANCE/NET.
if {$opt(keep) ne ""} {
  puts "synth: keeping nets $opt(keep)"
  set kept {}
  foreach names $opt(keep) {
    set nets {}
    foreach name [split $names |] {
      set pattern [string map {[ \\[ ] \\]} $name]
      set nets [get_nets -quiet $pattern]
      if {[llength $nets] == 0} {
        set nets [get_nets -quiet "$pattern\\\[*\\\]"]
      }
      if {[llength $nets] > 0} {
        puts "synth: keeping $name"
        break
      }
    }
    if {[llength $nets] == 0} {
      error "synth.tcl: no net $names to keep"
    }
    lappend kept {*}$nets
  }
  set_dont_touch $kept
}

# Build the netlist, with the stages for the equivalence check if asked
puts "synth: mapping"
if {$opt(stages) ne ""} {
  file delete -force $opt(stages)
  synthesize -stages $opt(stages)
} else {
  synthesize
}

# Write netlist and reports
write_netlist $out/$top.v
report_results > $out/results.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_cell_usage > $out/area.rpt
report_checks -path_count 20 > $out/timing.rpt
report_checks -path_count 200 -format end > $out/endpoints.rpt

# Collect the timed endpoints
set ends [concat [all_registers -data_pins] [all_outputs]]
foreach macro [get_cells -filter "is_macro==true" *] {
  foreach pin [get_pins -of_objects $macro -filter "direction==input"] {
    lappend ends $pin
  }
}

# Worst slack of each unit
array set worst {}
array set worst_end {}
array set failing {}
array set total {}
foreach pin $ends {
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    continue
  }
  set name [get_full_name $pin]
  set unit $top
  set path [string map {\\ "" . /} $name]
  if {[regexp {^(u_\w+)/(u_\w+)/} $path -> block instance] && [lsearch -exact $blocks $block] >= 0} {
    set unit $block/$instance
  } elseif {[regexp {^(u_\w+)/} $path -> instance]} {
    set unit $instance
  }
  if {![info exists worst($unit)] || $slack < $worst($unit)} {
    set worst($unit) $slack
    set worst_end($unit) $pin
  }
  if {$slack < 0} {
    incr failing($unit)
    set total($unit) [expr {[info exists total($unit)] ? $total($unit) + $slack : $slack}]
  }
}

# Cells and area of each module
array set module_cells {}
array set module_area {}
set handle [open $out/area.rpt]
set module ""
foreach line [split [read $handle] "\n"] {
  if {[regexp {^=== (\S+) ===} $line -> module]} {
    continue
  }
  if {$module ne "" && [regexp {^\s*(\d+)\s+([0-9.]+)\s+cells\s*$} $line -> count area]} {
    set module_cells($module) $count
    set module_area($module) $area
    set module ""
  }
}
close $handle

# Write the unit table
set handle [open $out/units.rpt w]
puts $handle [format "%-30s %-22s %8s %11s %10s %8s %11s  %s" \
    unit module cells area_um2 wns_ps failing tns_ps "worst endpoint"]
foreach unit [lsort [array names worst]] {
  set module $top
  if {[dict exists $units $unit]} {
    set module [dict get $units $unit]
  }
  set cells "-"
  set area "-"
  foreach name [array names module_cells] {
    if {$name eq $module || [string match ${module}__* $name] || [string match ${module}\$* $name]} {
      set cells $module_cells($name)
      set area $module_area($name)
    }
  }
  set count [expr {[info exists failing($unit)] ? $failing($unit) : 0}]
  set sum [expr {[info exists total($unit)] ? $total($unit) : 0.0}]
  puts $handle [format "%-30s %-22s %8s %11s %10.1f %8d %11.1f  %s" \
      $unit $module $cells $area $worst($unit) $count $sum [get_full_name $worst_end($unit)]]
}
close $handle

# Write the worst path of each unit
set handle [open $out/unit_paths.rpt w]
close $handle
foreach unit [lsort [array names worst]] {
  report_checks -to $worst_end($unit) >> $out/unit_paths.rpt
}
puts "synth: done, reports in $out"
