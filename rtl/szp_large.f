// Large build, with the szp_gate parameter defaults
rtl/pkg/szp_pkg.sv
// Unit packages
rtl/exposure/szp_exposure_pkg.sv
rtl/lookup/szp_lookup_pkg.sv
rtl/order/szp_order_pkg.sv
rtl/order/szp_order_lane_pkg.sv
rtl/rate/szp_rate_pkg.sv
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
rtl/if/szp_recancel_if.sv
rtl/if/szp_rec_if.sv
rtl/if/szp_slot_if.sv
rtl/if/szp_verdict_if.sv
rtl/kill/szp_gate_cancel_if.sv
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
rtl/egress/szp_egress_cancel.sv
rtl/lookup/szp_cuckoo_writes.sv
rtl/lookup/szp_cuckoo_core.sv
rtl/lookup/szp_lookup_freelist.sv
rtl/lookup/szp_lookup_instr.sv
rtl/lookup/szp_lookup_coid_location.sv
rtl/lookup/szp_lookup_coid.sv
rtl/lookup/szp_lookup_ai.sv
rtl/lookup/szp_lookup.sv
rtl/static/szp_static_tick.sv
rtl/static/szp_static_collar.sv
rtl/static/szp_static_notional.sv
rtl/static/szp_static_reference.sv
rtl/static/szp_static.sv
rtl/order/szp_order_notional.sv
rtl/order/szp_order_free_list.sv
rtl/order/szp_order_store.sv
rtl/order/szp_order_reserve.sv
rtl/order/szp_order_verdict.sv
rtl/order/szp_order_commit.sv
rtl/order/szp_order_table.sv
rtl/order/szp_exec_view.sv
rtl/order/szp_exec_release.sv
rtl/order/szp_exec_apply.sv
rtl/order/szp_exec.sv
rtl/exposure/szp_exposure_fill.sv
rtl/exposure/szp_exposure_view.sv
rtl/exposure/szp_exposure_net.sv
rtl/exposure/szp_exposure_exec_math.sv
rtl/exposure/szp_exposure_order_math.sv
rtl/exposure/szp_exposure_ledger.sv
rtl/exposure/szp_exposure_readback.sv
rtl/exposure/szp_exposure.sv
rtl/rate/szp_rate_session.sv
rtl/rate/szp_rate_account.sv
rtl/rate/szp_rate.sv
rtl/config/szp_config_epoch_counter.sv
rtl/config/szp_config_epoch.sv
rtl/config/szp_config_version_select.sv
rtl/config/szp_config_limit_table.sv
rtl/config/szp_config_tick_check.sv
rtl/config/szp_config_stage.sv
rtl/config/szp_config_regs.sv
rtl/config/szp_config.sv
rtl/audit/szp_audit_counters.sv
rtl/audit/szp_audit_fifo.sv
rtl/audit/szp_audit.sv
rtl/kill/szp_kill_verdict.sv
rtl/kill/szp_order_summary.sv
rtl/kill/szp_kill_copy.sv
rtl/kill/szp_kill_sweep.sv
rtl/kill/szp_kill.sv
rtl/top/szp_gate.sv
