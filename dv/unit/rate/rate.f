rtl/pkg/szp_pkg.sv
rtl/rate/szp_rate_pkg.sv
rtl/if/szp_slot_if.sv
rtl/if/szp_ledger_if.sv
rtl/if/szp_limit_read_if.sv
rtl/if/szp_verdict_if.sv
rtl/common/szp_ram_1r1w.sv
rtl/sva/szp_ram_1r1w_checker.sv
rtl/sva/szp_common_bind.sv
rtl/rate/szp_rate_session.sv
rtl/rate/szp_rate_account.sv
rtl/rate/szp_rate.sv
rtl/sva/szp_rate_chk.sv
dv/unit/rate/tb_szp_rate_bench.sv
dv/unit/rate/tb_szp_rate.sv
dv/unit/rate/tb_szp_rate_small.sv
