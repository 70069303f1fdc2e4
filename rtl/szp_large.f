// Large build, with the szp_gate parameter defaults
rtl/pkg/szp_pkg.sv
// Unit packages
// Interfaces
rtl/if/szp_axil_if.sv
rtl/if/szp_cmd_if.sv
rtl/if/szp_exec_delta_if.sv
rtl/if/szp_handoff_if.sv
rtl/if/szp_hash_update_if.sv
rtl/if/szp_ledger_if.sv
rtl/if/szp_limit_read_if.sv
rtl/if/szp_lookup_if.sv
rtl/if/szp_order_ctx_if.sv
rtl/if/szp_order_exec_if.sv
rtl/if/szp_readback_if.sv
rtl/if/szp_rec_if.sv
rtl/if/szp_slot_if.sv
rtl/if/szp_verdict_if.sv
// Common blocks
rtl/common/szp_ram_1rw.sv
rtl/common/szp_ram_1r1w.sv
rtl/common/szp_ram_2r1w.sv
rtl/common/szp_fifo.sv
// Units
rtl/ingress/szp_framer.sv
rtl/ingress/szp_issue.sv
rtl/egress/szp_decision.sv
rtl/egress/szp_egress_queue.sv
rtl/egress/szp_egress.sv
