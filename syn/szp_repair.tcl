# Gate timing after fanout repair

set out $::env(SZP_OUT)
set handle [open $out/design.txt]
set design [string trim [read $handle]]
close $handle

# Load the libraries and the netlist
foreach lef $::env(SZP_LEFS) {
  read_lef $lef
}
foreach lib [concat $::env(SZP_CELL_LIBS) $::env(SZP_MACRO_LIBS)] {
  read_liberty $lib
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

set prefix repaired
source $::env(SZP_ROOT)/syn/szp_report.tcl

# Keep the buffered netlist for the block timing
write_verilog $out/repaired.v
