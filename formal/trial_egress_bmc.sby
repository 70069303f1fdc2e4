[tasks]
depth_6
depth_5

[options]
mode bmc
depth 30

[engines]
smtbmc yices

[script]
depth_6: read_slang -D SYNTHESIS -G DEPTH=6 --top szp_egress_queue_formal szp_pkg.sv szp_egress_queue.sv szp_egress_queue_formal.sv
depth_5: read_slang -D SYNTHESIS -G DEPTH=5 --top szp_egress_queue_formal szp_pkg.sv szp_egress_queue.sv szp_egress_queue_formal.sv
prep -top szp_egress_queue_formal

[files]
../rtl/pkg/szp_pkg.sv
../rtl/egress/szp_egress_queue.sv
szp_egress_queue_formal.sv
