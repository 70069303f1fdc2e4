[tasks]
depth_3
depth_6

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
depth_6: read_slang -D SYNTHESIS -G DEPTH=6 --top szp_egress_queue_formal szp_pkg.sv szp_egress_queue.sv szp_egress_queue_formal.sv
depth_3: read_slang -D SYNTHESIS -G DEPTH=3 --top szp_egress_queue_formal szp_pkg.sv szp_egress_queue.sv szp_egress_queue_formal.sv
prep -top szp_egress_queue_formal
flatten
memory_map
opt -fast
techmap
opt -fast
setundef -anyseq

[files]
../rtl/pkg/szp_pkg.sv
../rtl/egress/szp_egress_queue.sv
szp_egress_queue_formal.sv
