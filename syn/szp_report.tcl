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
