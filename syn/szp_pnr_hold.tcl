# Hold repair budget for a unit run

# Let timing repair add as many buffers as the unit has instances, instead of
# the flow's 20 %. Every output of a unit must hold until 100 ps after the
# clock at its registers, and a registered output gets about 65 ps of that
# from its flop and wire at the fast corner, so each output bit takes about
# three hold buffers. The framer's 491 output bits alone need more than 40 %.
rename repair_timing_helper szp_flow_repair_timing_helper
proc repair_timing_helper { args } {
  szp_flow_repair_timing_helper {*}$args -max_buffer_percent 100
}
