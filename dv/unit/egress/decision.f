rtl/pkg/szp_pkg.sv
rtl/if/szp_slot_if.sv
rtl/if/szp_lookup_if.sv
rtl/if/szp_verdict_if.sv
rtl/if/szp_order_ctx_if.sv
rtl/if/szp_ledger_if.sv
rtl/if/szp_handoff_if.sv
rtl/kill/szp_gate_cancel_if.sv
rtl/common/szp_ram_1r1w.sv
rtl/sva/szp_ram_1r1w_checker.sv
rtl/sva/szp_common_bind.sv
rtl/egress/szp_decision.sv
rtl/sva/szp_decision_chk.sv
dv/unit/egress/tb_szp_decision.sv
