# Gate timing reports

# Report setup and hold
report_checks -path_delay max -group_path_count 400 -endpoint_path_count 1 \
  -format summary > $out/${prefix}_summary.txt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout capacitance slew} -digits 1 > $out/${prefix}_paths.txt
report_checks -path_delay min -group_path_count 10 -endpoint_path_count 1 \
  -format summary > $out/${prefix}_hold.txt
set report [open $out/${prefix}_totals.txt w]
puts $report "wns [sta::format_time [sta::worst_slack_cmd max] 1]"
puts $report "tns [sta::format_time [sta::total_negative_slack_cmd max] 1]"
puts $report "failing [sta::endpoint_violation_count max]"
puts $report "whs [sta::format_time [sta::worst_slack_cmd min] 1]"
puts $report "hold_failing [sta::endpoint_violation_count min]"
close $report

if {$::env(SZP_UNIT) eq ""} {
  # Group startpoints by top-level instance
  set groups [dict create]
  foreach register [all_registers] {
    set name [string map {\\ {}} [get_full_name $register]]
    set slash [string first / $name]
    if {$slash < 0} {
      dict lappend groups top $register
    } else {
      dict lappend groups [string range $name 0 [expr {$slash - 1}]] $register
    }
  }

  # Report the worst paths of each group, and the worst one in full
  set report [open $out/${prefix}_units.txt w]
  close $report
  set report [open $out/${prefix}_unit_paths.txt w]
  close $report
  foreach group [lsort [dict keys $groups]] {
    foreach name [list ${prefix}_units.txt ${prefix}_unit_paths.txt] {
      set report [open $out/$name a]
      puts $report "group $group"
      close $report
    }
    report_checks -from [dict get $groups $group] -path_delay max -group_path_count 100 \
      -endpoint_path_count 1 -format summary >> $out/${prefix}_units.txt
    report_checks -from [dict get $groups $group] -path_delay max \
      -fields {fanout} -digits 1 >> $out/${prefix}_unit_paths.txt
  }
  set report [open $out/${prefix}_units.txt a]
  puts $report "group inputs"
  close $report
  report_checks -from [delete_from_list [all_inputs] [get_ports clk]] -path_delay max \
    -group_path_count 100 -endpoint_path_count 1 -format summary >> $out/${prefix}_units.txt
}

if {$::env(SZP_UNIT) ne ""} {
  # Report the worst slack of each macro pin kind
  set kinds [dict create]
  foreach instance [get_cells *] {
    if {![string match fake* [get_property $instance ref_name]]} {
      continue
    }
    foreach pin [get_pins -of_objects $instance -filter "direction == input"] {
      set kind [get_property $pin lib_pin_name]
      regsub {\[\d+\]$} $kind {} kind
      set slack [get_property $pin slack_max]
      if {[string match *clk $kind] || ![string is double -strict $slack] || $slack > 1e9} {
        continue
      }
      if {[dict exists $kinds $kind]} {
        lassign [dict get $kinds $kind] worst pins failing
      } else {
        lassign [list $slack 0 0] worst pins failing
      }
      dict set kinds $kind [list [expr {min($worst, $slack)}] [incr pins] \
        [expr {$failing + ($slack < 0)}]]
    }
  }
  set report [open $out/${prefix}_macro_pins.txt w]
  dict for {kind entry} $kinds {
    puts $report "$kind [format %.1f [lindex $entry 0]] [lindex $entry 1] [lindex $entry 2]"
  }
  close $report

  # Find the worst paths from input ports to each output port
  # Enumeration goes worst first, so an input of the fanin that the first
  # $depth paths to an output miss has no worse slack than the last of them,
  # and that slack is written as its bound.
  set depth 64
  set data_inputs [delete_from_list [all_inputs] [get_ports -quiet {clk rst}]]
  set input_names [dict create]
  foreach port $data_inputs {
    dict set input_names [get_full_name $port] 1
  }
  set through [dict create]
  set last [dict create]
  set count [dict create]
  if {[llength $data_inputs] > 0} {
    set paths [find_timing_paths -from $data_inputs -to [all_outputs] -path_delay max \
      -endpoint_path_count $depth -group_path_count [expr {$depth * [llength [all_outputs]]}] \
      -unique_paths_to_endpoint]
    foreach path $paths {
      set start [get_full_name [get_property $path startpoint]]
      set end [get_full_name [get_property $path endpoint]]
      set slack [get_property $path slack]
      if {![dict exists $through $end $start]} {
        dict set through $end $start $slack
      }
      dict set last $end $slack
      dict incr count $end
    }
  }

  # Write each input-to-output pair, exact or bounded
  set report [open $out/${prefix}_through.txt w]
  foreach port [all_outputs] {
    set end [get_full_name $port]
    if {![dict exists $through $end]} {
      continue
    }
    dict for {start slack} [dict get $through $end] {
      puts $report "through $start $end $slack exact"
    }
    if {[dict get $count $end] < $depth} {
      continue
    }
    foreach pin [get_fanin -to $port -startpoints_only -flat] {
      set start [get_full_name $pin]
      if {[dict exists $input_names $start] && ![dict exists $through $end $start]} {
        puts $report "through $start $end [dict get $last $end] bound"
      }
    }
  }

  # Time the ports again without the paths between them
  set_false_path -from $data_inputs -to [all_outputs]
  foreach port [concat $data_inputs [all_outputs]] {
    set name [get_full_name $port]
    set direction [get_property $port direction]
    set slack [get_property $port slack_max]
    if {![string is double -strict $slack] || abs($slack) > 1e9} {
      set slack none
    }
    if {$direction eq "input"} {
      puts $report "captured $name $slack"
    } else {
      puts $report "registered $name $slack"
    }
  }
  close $report
}
