rtl/pkg/szp_pkg.sv
rtl/if/szp_slot_if.sv
rtl/if/szp_ledger_if.sv
rtl/if/szp_order_ctx_if.sv
rtl/if/szp_verdict_if.sv
rtl/kill/szp_gate_cancel_if.sv
rtl/if/szp_recancel_if.sv
rtl/common/szp_ram_1r1w.sv
rtl/common/szp_ram_2r1w.sv
rtl/common/szp_fifo.sv
rtl/sva/szp_ram_1r1w_checker.sv
rtl/sva/szp_ram_2r1w_checker.sv
rtl/sva/szp_fifo_checker.sv
rtl/sva/szp_ram_1rw_checker.sv
rtl/common/szp_ram_1rw.sv
rtl/sva/szp_common_bind.sv
rtl/kill/szp_kill_verdict.sv
rtl/kill/szp_order_summary.sv
rtl/kill/szp_kill_copy.sv
rtl/kill/szp_kill_sweep.sv
rtl/kill/szp_kill.sv
rtl/sva/szp_kill_chk.sv
rtl/sva/szp_kill_sweep_chk.sv
-GNUM_HANDLES=65536
dv/unit/kill/tb_szp_kill.sv
