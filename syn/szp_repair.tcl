# Gate timing after fanout and hold repair

set out $::env(SZP_OUT)
set handle [open $out/design.txt]
set design [string trim [read $handle]]
close $handle

# Load the libraries of both corners and the netlist
# The macros have one Liberty view, which serves both corners.
foreach lef $::env(SZP_LEFS) {
  read_lef $lef
}
define_corners slow fast
foreach lib [concat $::env(SZP_CELL_LIBS) $::env(SZP_MACRO_LIBS)] {
  read_liberty -corner slow $lib
}
foreach lib [concat $::env(SZP_FAST_CELL_LIBS) $::env(SZP_MACRO_LIBS)] {
  read_liberty -corner fast $lib
}
read_verilog $out/netlist.v
link_design $design
read_sdc $::env(SZP_SDC)
source $::env(SZP_SET_RC)

# Buffer nets over the Liberty slew and load limits
# Nothing is placed yet, so wires add no load and the repair stays close to
# the buffering that placement itself would do. Ports get a buffer first
# because repair_design leaves nets driven by a port alone.
foreach pattern $::env(SZP_DONT_USE) {
  set_dont_use [get_lib_cells $pattern]
}
buffer_ports
repair_design -pre_placement -verbose

# Repair hold at the fast corner
# A registered output reaches its port about 60 ps after the clock at the
# fast corner, short of the 100 ps that the minimum output delay asks, so
# hold buffers go in here rather than only in layout. Each output bit takes
# three to five, so the buffer budget is the unit's instance count, the most
# that repair_timing takes. A framer needs more than that, so a second pass
# goes on from the instance count that the first one left. Repair aims 10 ps
# above zero so that the block timing, which drives the same port loads,
# keeps a margin. Setup may not be given up for it.
if {[catch {repair_timing -hold -hold_margin 10 -max_buffer_percent 100 -verbose} message]} {
  puts "hold repair stopped ($message), repairing again"
  repair_timing -hold -hold_margin 10 -max_buffer_percent 100 -verbose
}

set prefix repaired
source $::env(SZP_ROOT)/syn/szp_report.tcl

# Keep the buffered netlist for the block timing
write_verilog $out/repaired.v
