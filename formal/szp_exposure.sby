[tasks]
order
release release_group
release_15 release_group
net net_group
net_15 net_group
order_half

[options]
order: mode bmc
order: depth 16
release_group: mode bmc
release: depth 16
release_15: depth 15
net_group: mode bmc
net: depth 16
net_15: depth 15
order_half: mode prove
order_half: depth 2

[engines]
smtbmc bitwuzla

[script]
order: read_slang -D SYNTHESIS -D CHECK_ORDER -G NUM_HANDLES=2 --top szp_exposure_formal szp_pkg.sv szp_exposure_pkg.sv szp_slot_if.sv szp_lookup_if.sv szp_limit_read_if.sv szp_order_ctx_if.sv szp_exec_delta_if.sv szp_ledger_if.sv szp_verdict_if.sv szp_hash_update_if.sv szp_readback_if.sv szp_ram_1r1w.sv szp_ram_2r1w.sv szp_exposure_fill_free.sv szp_exposure_view.sv szp_exposure_net.sv szp_exposure_exec_math.sv szp_exposure_order_math.sv szp_exposure_ledger.sv szp_exposure_readback.sv szp_exposure.sv szp_exposure_formal.sv
release_group: read_slang -D SYNTHESIS -D CHECK_RELEASE -G NUM_HANDLES=2 --top szp_exposure_formal szp_pkg.sv szp_exposure_pkg.sv szp_slot_if.sv szp_lookup_if.sv szp_limit_read_if.sv szp_order_ctx_if.sv szp_exec_delta_if.sv szp_ledger_if.sv szp_verdict_if.sv szp_hash_update_if.sv szp_readback_if.sv szp_ram_1r1w.sv szp_ram_2r1w.sv szp_exposure_fill_free.sv szp_exposure_view.sv szp_exposure_net.sv szp_exposure_exec_math.sv szp_exposure_order_math.sv szp_exposure_ledger.sv szp_exposure_readback.sv szp_exposure.sv szp_exposure_formal.sv
net_group: read_slang -D SYNTHESIS -D CHECK_NET -G NUM_HANDLES=2 --top szp_exposure_formal szp_pkg.sv szp_exposure_pkg.sv szp_slot_if.sv szp_lookup_if.sv szp_limit_read_if.sv szp_order_ctx_if.sv szp_exec_delta_if.sv szp_ledger_if.sv szp_verdict_if.sv szp_hash_update_if.sv szp_readback_if.sv szp_ram_1r1w.sv szp_ram_2r1w.sv szp_exposure_fill_free.sv szp_exposure_view.sv szp_exposure_net.sv szp_exposure_exec_math.sv szp_exposure_order_math.sv szp_exposure_ledger.sv szp_exposure_readback.sv szp_exposure.sv szp_exposure_formal.sv
order_half: read_slang -D SYNTHESIS -D CHECK_ORDER -D ORDER_INDUCTION -G NUM_HANDLES=2 --top szp_exposure_formal szp_pkg.sv szp_exposure_pkg.sv szp_slot_if.sv szp_lookup_if.sv szp_limit_read_if.sv szp_order_ctx_if.sv szp_exec_delta_if.sv szp_ledger_if.sv szp_verdict_if.sv szp_hash_update_if.sv szp_readback_if.sv szp_ram_1r1w.sv szp_ram_2r1w.sv szp_exposure_fill_free.sv szp_exposure_view.sv szp_exposure_net.sv szp_exposure_exec_math.sv szp_exposure_order_math.sv szp_exposure_ledger.sv szp_exposure_readback.sv szp_exposure.sv szp_exposure_formal.sv
hierarchy -check -top szp_exposure_formal
proc
future
opt_expr -keepdc
opt_clean
opt -noff -keepdc
wreduce -keepdc
opt_clean
memory_collect
opt -noff -keepdc -fast

[files]
../rtl/pkg/szp_pkg.sv
../rtl/exposure/szp_exposure_pkg.sv
../rtl/if/szp_slot_if.sv
../rtl/if/szp_lookup_if.sv
../rtl/if/szp_limit_read_if.sv
../rtl/if/szp_order_ctx_if.sv
../rtl/if/szp_exec_delta_if.sv
../rtl/if/szp_ledger_if.sv
../rtl/if/szp_verdict_if.sv
../rtl/if/szp_hash_update_if.sv
../rtl/if/szp_readback_if.sv
../rtl/common/szp_ram_1r1w.sv
../rtl/common/szp_ram_2r1w.sv
szp_exposure_fill_free.sv
../rtl/exposure/szp_exposure_view.sv
../rtl/exposure/szp_exposure_net.sv
../rtl/exposure/szp_exposure_exec_math.sv
../rtl/exposure/szp_exposure_order_math.sv
../rtl/exposure/szp_exposure_ledger.sv
../rtl/exposure/szp_exposure_readback.sv
../rtl/exposure/szp_exposure.sv
szp_exposure_formal.sv
