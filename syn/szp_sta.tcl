# Gate static timing

set out $::env(SZP_OUT)
set handle [open $out/design.txt]
set design [string trim [read $handle]]
close $handle

# Load the netlist
foreach lib [concat $::env(SZP_CELL_LIBS) $::env(SZP_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $design
read_sdc $::env(SZP_SDC)

set prefix timing
source $::env(SZP_ROOT)/syn/szp_report.tcl
