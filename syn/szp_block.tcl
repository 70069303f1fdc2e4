# Block timing

set out $::env(SZP_OUT)

# Load the unit netlists and the glue
foreach lib [concat $::env(SZP_CELL_LIBS) $::env(SZP_MACRO_LIBS)] {
  read_liberty $lib
}
foreach netlist $::env(SZP_NETLISTS) {
  puts "block: reading $netlist"
  read_verilog $netlist
}
link_design $::env(SZP_TOP)
read_sdc $::env(SZP_SDC)

source $::env(SZP_ROOT)/syn/szp_block_report.tcl
block_report $::env(SZP_DELAY) $out $::env(SZP_CHECK)
