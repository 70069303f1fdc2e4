rtl/pkg/szp_pkg.sv
rtl/if/szp_slot_if.sv
rtl/if/szp_handoff_if.sv
rtl/if/szp_readback_if.sv
rtl/common/szp_ram_1rw.sv
rtl/common/szp_ram_1r1w.sv
rtl/common/szp_ram_2r1w.sv
rtl/common/szp_fifo.sv
rtl/audit/szp_audit_counters.sv
rtl/audit/szp_audit_fifo.sv
rtl/audit/szp_audit.sv
rtl/sva/szp_ram_1rw_checker.sv
rtl/sva/szp_ram_1r1w_checker.sv
rtl/sva/szp_ram_2r1w_checker.sv
rtl/sva/szp_fifo_checker.sv
rtl/sva/szp_common_bind.sv
rtl/sva/szp_audit_chk.sv
rtl/sva/szp_audit_fifo_chk.sv
dv/unit/audit/tb_szp_audit.sv
