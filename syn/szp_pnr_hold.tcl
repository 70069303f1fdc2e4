# Hold repair budget for a unit run

# Let timing repair add buffers up to 40% of the instances instead of the
# flow's 20%. Every output of a unit must hold until 100 ps after the clock at
# its registers, so each bit of a wide registered output takes about two hold
# buffers, which on the decision alone passes the flow's limit.
rename repair_timing_helper szp_flow_repair_timing_helper
proc repair_timing_helper { args } {
  szp_flow_repair_timing_helper {*}$args -max_buffer_percent 40
}
