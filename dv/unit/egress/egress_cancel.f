rtl/pkg/szp_pkg.sv
rtl/if/szp_handoff_if.sv
rtl/kill/szp_gate_cancel_if.sv
rtl/common/szp_fifo.sv
rtl/sva/szp_fifo_checker.sv
rtl/egress/szp_egress_queue.sv
rtl/egress/szp_egress.sv
rtl/egress/szp_egress_cancel.sv
rtl/sva/szp_egress_queue_chk.sv
rtl/sva/szp_egress_chk.sv
dv/unit/egress/tb_szp_egress_cancel.sv
