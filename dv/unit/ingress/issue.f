rtl/pkg/szp_pkg.sv
rtl/if/szp_rec_if.sv
rtl/if/szp_readback_if.sv
rtl/if/szp_slot_if.sv
rtl/kill/szp_gate_cancel_if.sv
rtl/ingress/szp_issue.sv
rtl/sva/szp_issue_chk.sv
dv/unit/ingress/tb_szp_issue_bench.sv
dv/unit/ingress/tb_szp_issue.sv
