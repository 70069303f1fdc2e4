# Gate static timing

set out $::env(SZP_OUT)

# Load the netlist
foreach lib [concat $::env(SZP_CELL_LIBS) $::env(SZP_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $::env(SZP_TOP)
read_sdc $::env(SZP_SDC)

# Report setup and hold
report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 \
  -format summary > $out/timing_summary.txt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout capacitance slew} -digits 1 > $out/timing_paths.txt
report_checks -path_delay min -group_path_count 10 -endpoint_path_count 1 \
  -format summary > $out/timing_hold.txt
set report [open $out/timing_totals.txt w]
puts $report "wns [sta::format_time [sta::worst_slack_cmd max] 1]"
puts $report "tns [sta::format_time [sta::total_negative_slack_cmd max] 1]"
puts $report "failing [sta::endpoint_violation_count max]"
close $report
