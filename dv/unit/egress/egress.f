rtl/pkg/szp_pkg.sv
rtl/if/szp_handoff_if.sv
rtl/egress/szp_egress_queue.sv
rtl/egress/szp_egress.sv
rtl/sva/szp_egress_queue_chk.sv
rtl/sva/szp_egress_chk.sv
dv/unit/egress/tb_szp_egress.sv
