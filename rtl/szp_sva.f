// Checkers and binds, simulation only
rtl/sva/szp_ram_1rw_checker.sv
rtl/sva/szp_ram_1r1w_checker.sv
rtl/sva/szp_ram_2r1w_checker.sv
rtl/sva/szp_fifo_checker.sv
rtl/sva/szp_common_bind.sv
// Unit checkers and binds
rtl/sva/szp_framer_chk.sv
rtl/sva/szp_issue_chk.sv
rtl/sva/szp_decision_chk.sv
rtl/sva/szp_egress_chk.sv
rtl/sva/szp_egress_queue_chk.sv
rtl/sva/szp_exposure_chk.sv
rtl/sva/szp_exposure_proof_chk.sv
rtl/sva/szp_exposure_ends_chk.sv
rtl/sva/szp_static_chk.sv
rtl/sva/szp_rate_chk.sv
rtl/sva/szp_config_chk.sv
rtl/sva/szp_epoch_proof_chk.sv
rtl/sva/szp_audit_chk.sv
rtl/sva/szp_audit_fifo_chk.sv
rtl/sva/szp_order_table_chk.sv
rtl/sva/szp_exec_chk.sv
rtl/sva/szp_cuckoo_core_chk.sv
rtl/sva/szp_cuckoo_ahead_chk.sv
rtl/sva/szp_cuckoo_pause_chk.sv
rtl/sva/szp_lookup_freelist_chk.sv
rtl/sva/szp_lookup_coid_chk.sv
rtl/sva/szp_lookup_coid_location_chk.sv
rtl/sva/szp_lookup_ai_chk.sv
rtl/sva/szp_lookup_chk.sv
rtl/sva/szp_kill_chk.sv
rtl/sva/szp_kill_sweep_chk.sv
rtl/sva/szp_gate_hold_chk.sv
rtl/sva/szp_gate_reference_chk.sv
// Cover points of the test plan
rtl/sva/szp_cover_gate.sv
rtl/sva/szp_cover_exec.sv
rtl/sva/szp_cover_lookup_instr.sv
rtl/sva/szp_cover_rate.sv
rtl/sva/szp_cover_kill_sweep.sv
