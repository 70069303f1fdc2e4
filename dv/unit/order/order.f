rtl/pkg/szp_pkg.sv
rtl/order/szp_order_pkg.sv
rtl/order/szp_order_lane_pkg.sv
rtl/if/szp_slot_if.sv
rtl/if/szp_lookup_if.sv
rtl/if/szp_ledger_if.sv
rtl/if/szp_verdict_if.sv
rtl/if/szp_order_ctx_if.sv
rtl/if/szp_hash_update_if.sv
rtl/if/szp_readback_if.sv
rtl/if/szp_exec_delta_if.sv
rtl/if/szp_order_exec_if.sv
rtl/if/szp_recancel_if.sv
rtl/common/szp_ram_1rw.sv
rtl/common/szp_ram_1r1w.sv
rtl/common/szp_ram_2r1w.sv
rtl/common/szp_fifo.sv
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
rtl/sva/szp_ram_1rw_checker.sv
rtl/sva/szp_ram_1r1w_checker.sv
rtl/sva/szp_ram_2r1w_checker.sv
rtl/sva/szp_fifo_checker.sv
rtl/sva/szp_common_bind.sv
rtl/sva/szp_order_table_chk.sv
rtl/sva/szp_exec_chk.sv
dv/unit/order/order_model_pkg.sv
dv/unit/order/tb_order.sv
dv/unit/order/tb_order_tiny.sv
dv/unit/order/tb_order_four.sv
dv/unit/order/tb_order_small.sv
dv/unit/order/tb_order_large.sv
