-GNUM_INSTRUMENTS=16
-GNUM_HANDLES=32
rtl/pkg/szp_pkg.sv
rtl/if/szp_slot_if.sv
rtl/if/szp_ledger_if.sv
rtl/if/szp_order_ctx_if.sv
rtl/if/szp_exec_delta_if.sv
rtl/if/szp_hash_update_if.sv
rtl/if/szp_cmd_if.sv
rtl/if/szp_lookup_if.sv
rtl/common/szp_ram_1r1w.sv
rtl/common/szp_ram_2r1w.sv
rtl/common/szp_ram_1rw.sv
rtl/common/szp_fifo.sv
rtl/lookup/szp_lookup_pkg.sv
rtl/lookup/szp_cuckoo_writes.sv
rtl/lookup/szp_cuckoo_core.sv
rtl/lookup/szp_lookup_freelist.sv
rtl/lookup/szp_lookup_instr.sv
rtl/lookup/szp_lookup_coid_location.sv
rtl/lookup/szp_lookup_coid.sv
rtl/lookup/szp_lookup_ai.sv
rtl/lookup/szp_lookup.sv
rtl/sva/szp_ram_1rw_checker.sv
rtl/sva/szp_ram_1r1w_checker.sv
rtl/sva/szp_ram_2r1w_checker.sv
rtl/sva/szp_fifo_checker.sv
rtl/sva/szp_common_bind.sv
rtl/sva/szp_cuckoo_core_chk.sv
rtl/sva/szp_cuckoo_ahead_chk.sv
rtl/sva/szp_cuckoo_pause_chk.sv
rtl/sva/szp_lookup_freelist_chk.sv
rtl/sva/szp_lookup_coid_chk.sv
rtl/sva/szp_lookup_coid_location_chk.sv
rtl/sva/szp_lookup_ai_chk.sv
rtl/sva/szp_lookup_chk.sv
dv/unit/lookup/szp_lookup_tb.sv
