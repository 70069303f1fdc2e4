[tasks]
open
net
net_ends
gross
wrap
wrap_edge
step
reduce
sign

[options]
mode prove
depth 1
wrap_edge: mode cover
wrap_edge: depth 1
sign: depth 2

[engines]
smtbmc bitwuzla

[script]
open: read_slang -D SYNTHESIS -D CHECK_OPEN --top szp_exposure_compare_formal szp_pkg.sv szp_exposure_pkg.sv szp_exposure_compare_formal.sv
net: read_slang -D SYNTHESIS -D CHECK_NET --top szp_exposure_compare_formal szp_pkg.sv szp_exposure_pkg.sv szp_exposure_compare_formal.sv
net_ends: read_slang -D SYNTHESIS -D CHECK_NET_ENDS --top szp_exposure_compare_formal szp_pkg.sv szp_exposure_pkg.sv szp_exposure_compare_formal.sv
gross: read_slang -D SYNTHESIS -D CHECK_GROSS --top szp_exposure_compare_formal szp_pkg.sv szp_exposure_pkg.sv szp_exposure_compare_formal.sv
wrap: read_slang -D SYNTHESIS -D CHECK_WRAP --top szp_exposure_compare_formal szp_pkg.sv szp_exposure_pkg.sv szp_exposure_compare_formal.sv
wrap_edge: read_slang -D SYNTHESIS -D WRAP_EDGE --top szp_exposure_compare_formal szp_pkg.sv szp_exposure_pkg.sv szp_exposure_compare_formal.sv
step: read_slang -D SYNTHESIS -D CHECK_STEP --top szp_exposure_compare_formal szp_pkg.sv szp_exposure_pkg.sv szp_exposure_compare_formal.sv
reduce: read_slang -D SYNTHESIS -D CHECK_REDUCE --top szp_exposure_compare_formal szp_pkg.sv szp_exposure_pkg.sv szp_exposure_compare_formal.sv
sign: read_slang -D SYNTHESIS -D CHECK_SIGN --top szp_exposure_compare_formal szp_pkg.sv szp_exposure_pkg.sv szp_exposure_compare_formal.sv
prep -top szp_exposure_compare_formal

[files]
../rtl/pkg/szp_pkg.sv
../rtl/exposure/szp_exposure_pkg.sv
szp_exposure_compare_formal.sv
