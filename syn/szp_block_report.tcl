# Block timing reports

# Collect the unit boundary pins
# Clock and reset pins are left out because the clock is ideal and reset is a
# false path, so every path through the rest leaves or enters a unit.
proc unit_pins {direction} {
  set modules $::env(SZP_UNIT_MODULES)
  set pins {}
  set found {}
  foreach cell [get_cells *] {
    if {[lsearch -exact $modules [get_property $cell ref_name]] < 0} {
      continue
    }
    if {![get_property $cell is_hierarchical]} {
      error "unit [get_full_name $cell] has no netlist"
    }
    lappend found [get_property $cell ref_name]
    foreach pin [get_pins -of_objects $cell -filter "direction == $direction"] {
      set name [get_property $pin lib_pin_name]
      if {$name ne "clk" && $name ne "rst"} {
        lappend pins $pin
      }
    }
  }
  if {[llength [lsort -unique $found]] != [llength $modules] || [llength $found] != [llength $modules]} {
    error "the block holds [llength $found] of the [llength $modules] units"
  }
  return $pins
}

# Collect the timing endpoints inside the units
# A path from one unit into another is selected by where it ends, because a
# wire from one unit straight into the next crosses both boundary pins in one
# timing arc, and two -through lists never match both on the same arc.
proc unit_endpoints {} {
  set instances [dict create]
  foreach cell [get_cells *] {
    if {[lsearch -exact $::env(SZP_UNIT_MODULES) [get_property $cell ref_name]] >= 0} {
      dict set instances [get_full_name $cell] 1
    }
  }
  set endpoints {}
  foreach pin [all_registers -data_pins] {
    if {[dict exists $instances [lindex [split [get_full_name $pin] /] 0]]} {
      lappend endpoints $pin
    }
  }
  set macros 0
  foreach cell [get_cells -hierarchical *] {
    if {![string match fake* [get_property $cell ref_name]]} {
      continue
    }
    if {![dict exists $instances [lindex [split [get_full_name $cell] /] 0]]} {
      continue
    }
    incr macros
    foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
      lappend endpoints $pin
    }
  }
  puts "block: [llength $endpoints] endpoint pins inside the units, $macros macros"
  return $endpoints
}

proc count_failing {delay args} {
  set paths [find_timing_paths {*}$args -path_delay $delay -slack_max -0.001 \
    -group_path_count 1000000 -endpoint_path_count 1]
  return [llength $paths]
}

proc worst_slack {delay args} {
  set paths [find_timing_paths {*}$args -path_delay $delay -group_path_count 1 \
    -endpoint_path_count 1]
  if {[llength $paths] == 0} {
    return none
  }
  return [format %.1f [get_property [lindex $paths 0] slack]]
}

proc block_report {delay out check} {
  set unit_inputs [unit_pins input]
  set unit_outputs [unit_pins output]
  set boundary [concat $unit_inputs $unit_outputs]
  puts "block: [llength $unit_inputs] unit input pins, [llength $unit_outputs] unit output pins"
  if {[llength $unit_inputs] == 0 || [llength $unit_outputs] == 0} {
    error "no unit boundary pins found below $::env(SZP_TOP)"
  }
  set slack_name [expr {$delay eq "max" ? "wns" : "whs"}]

  # Report the whole block
  report_checks -path_delay $delay -group_path_count 400 -endpoint_path_count 1 \
    -format summary > $out/${check}_summary.txt
  report_checks -path_delay $delay -group_path_count 5 -endpoint_path_count 1 \
    -fields {fanout capacitance slew} -digits 1 > $out/${check}_paths.txt
  set report [open $out/${check}_totals.txt w]
  puts $report "$slack_name [worst_slack $delay]"
  if {$delay eq "max"} {
    puts $report "tns [sta::format_time [sta::total_negative_slack_cmd max] 1]"
  }
  puts $report "failing [sta::endpoint_violation_count $delay]"

  # Report the paths through a unit boundary
  set prefix [expr {$delay eq "max" ? "cross" : "cross_hold"}]
  report_checks -through $boundary -path_delay $delay -group_path_count 400 \
    -endpoint_path_count 1 -format summary > $out/${prefix}_summary.txt
  report_checks -through $boundary -path_delay $delay -group_path_count 5 \
    -endpoint_path_count 1 -fields {fanout capacitance slew} -digits 1 > $out/${prefix}_paths.txt
  set short [expr {$delay eq "max" ? "wns" : "whs"}]
  puts $report "cross_$short [worst_slack $delay -through $boundary]"
  puts $report "cross_failing [count_failing $delay -through $boundary]"

  # Report the paths that leave one unit and end inside a unit
  if {$delay eq "max"} {
    set endpoints [unit_endpoints]
    if {[llength $endpoints] == 0} {
      error "no register or macro pins found inside the units"
    }
    report_checks -through $unit_outputs -to $endpoints -path_delay $delay \
      -group_path_count 400 -endpoint_path_count 1 -format summary > $out/between_summary.txt
    report_checks -through $unit_outputs -to $endpoints -path_delay $delay \
      -group_path_count 5 -endpoint_path_count 1 -fields {fanout capacitance slew} -digits 1 \
      > $out/between_paths.txt
    puts $report "between_wns [worst_slack $delay -through $unit_outputs -to $endpoints]"
    puts $report "between_failing [count_failing $delay -through $unit_outputs -to $endpoints]"
  }

  # Report hold at the block ports
  # The minimum port delays of the SDC are the only hold budget of a port, so
  # the paths from the inputs and to the outputs get figures of their own. The
  # output summary lists every output bit.
  if {$delay eq "min"} {
    set inputs [delete_from_list [all_inputs] [get_ports {clk rst}]]
    set outputs [all_outputs]
    set rows [list input 400 output [llength $outputs]]
    foreach {name direction ports} [list input -from $inputs output -to $outputs] {
      report_checks $direction $ports -path_delay min -group_path_count [dict get $rows $name] \
        -endpoint_path_count 1 -format summary > $out/${name}_hold_summary.txt
      report_checks $direction $ports -path_delay min -group_path_count 5 \
        -endpoint_path_count 1 -fields {fanout capacitance slew} -digits 1 > $out/${name}_hold_paths.txt
      puts $report "${name}_whs [worst_slack min $direction $ports]"
      puts $report "${name}_failing [count_failing min $direction $ports]"
    }

    # Report hold between registers alone
    set registers [all_registers]
    report_checks -from $registers -to $registers -path_delay min -group_path_count 400 \
      -endpoint_path_count 1 -format summary > $out/register_hold_summary.txt
    puts $report "register_whs [worst_slack min -from $registers -to $registers]"
    puts $report "register_failing [count_failing min -from $registers -to $registers]"
  }
  close $report
}
