[tasks]
order_16 order_group
release_16 release_group
net_16 net_group

[options]
mode bmc
depth 22

[engines]
smtbmc bitwuzla

[script]
order_group: read_slang -D SYNTHESIS -D CHECK_ORDER -D SZP_LEDGER_NOTIONAL_W=16 -G NUM_HANDLES=2 --top szp_exposure_formal szp_pkg.sv szp_exposure_pkg.sv szp_slot_if.sv szp_lookup_if.sv szp_limit_read_if.sv szp_order_ctx_if.sv szp_exec_delta_if.sv szp_ledger_if.sv szp_verdict_if.sv szp_hash_update_if.sv szp_readback_if.sv szp_ram_1r1w.sv szp_ram_2r1w.sv szp_exposure_fill_free.sv szp_exposure_view.sv szp_exposure_net.sv szp_exposure_exec_math.sv szp_exposure_order_math.sv szp_exposure_ledger.sv szp_exposure_readback.sv szp_exposure.sv szp_exposure_formal.sv
release_group: read_slang -D SYNTHESIS -D CHECK_RELEASE -D SZP_LEDGER_NOTIONAL_W=16 -G NUM_HANDLES=2 --top szp_exposure_formal szp_pkg.sv szp_exposure_pkg.sv szp_slot_if.sv szp_lookup_if.sv szp_limit_read_if.sv szp_order_ctx_if.sv szp_exec_delta_if.sv szp_ledger_if.sv szp_verdict_if.sv szp_hash_update_if.sv szp_readback_if.sv szp_ram_1r1w.sv szp_ram_2r1w.sv szp_exposure_fill_free.sv szp_exposure_view.sv szp_exposure_net.sv szp_exposure_exec_math.sv szp_exposure_order_math.sv szp_exposure_ledger.sv szp_exposure_readback.sv szp_exposure.sv szp_exposure_formal.sv
net_group: read_slang -D SYNTHESIS -D CHECK_NET -D SZP_LEDGER_NOTIONAL_W=16 -G NUM_HANDLES=2 --top szp_exposure_formal szp_pkg.sv szp_exposure_pkg.sv szp_slot_if.sv szp_lookup_if.sv szp_limit_read_if.sv szp_order_ctx_if.sv szp_exec_delta_if.sv szp_ledger_if.sv szp_verdict_if.sv szp_hash_update_if.sv szp_readback_if.sv szp_ram_1r1w.sv szp_ram_2r1w.sv szp_exposure_fill_free.sv szp_exposure_view.sv szp_exposure_net.sv szp_exposure_exec_math.sv szp_exposure_order_math.sv szp_exposure_ledger.sv szp_exposure_readback.sv szp_exposure.sv szp_exposure_formal.sv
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
