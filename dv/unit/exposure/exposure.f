+incdir+dv/unit/exposure
rtl/pkg/szp_pkg.sv
rtl/if/szp_slot_if.sv
rtl/if/szp_lookup_if.sv
rtl/if/szp_limit_read_if.sv
rtl/if/szp_order_ctx_if.sv
rtl/if/szp_exec_delta_if.sv
rtl/if/szp_ledger_if.sv
rtl/if/szp_verdict_if.sv
rtl/if/szp_hash_update_if.sv
rtl/if/szp_readback_if.sv
rtl/common/szp_ram_1rw.sv
rtl/common/szp_ram_1r1w.sv
rtl/common/szp_ram_2r1w.sv
rtl/common/szp_fifo.sv
rtl/exposure/szp_exposure_pkg.sv
rtl/exposure/szp_exposure_fill.sv
rtl/exposure/szp_exposure_view.sv
rtl/exposure/szp_exposure_net.sv
rtl/exposure/szp_exposure_exec_math.sv
rtl/exposure/szp_exposure_order_math.sv
rtl/exposure/szp_exposure_ledger.sv
rtl/exposure/szp_exposure_readback.sv
rtl/exposure/szp_exposure.sv
rtl/sva/szp_ram_1rw_checker.sv
rtl/sva/szp_ram_1r1w_checker.sv
rtl/sva/szp_ram_2r1w_checker.sv
rtl/sva/szp_fifo_checker.sv
rtl/sva/szp_common_bind.sv
rtl/sva/szp_exposure_chk.sv
rtl/sva/szp_exposure_ends_chk.sv
dv/unit/exposure/tb_szp_exposure_model.sv
dv/unit/exposure/tb_szp_exposure.sv
dv/unit/exposure/tb_szp_exposure_large.sv
