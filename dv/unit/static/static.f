rtl/pkg/szp_pkg.sv
rtl/if/szp_slot_if.sv
rtl/if/szp_lookup_if.sv
rtl/if/szp_limit_read_if.sv
rtl/if/szp_rec_if.sv
rtl/if/szp_verdict_if.sv
rtl/common/szp_ram_1r1w.sv
rtl/static/szp_static_reference.sv
rtl/static/szp_static_notional.sv
rtl/static/szp_static_tick.sv
rtl/static/szp_static_collar.sv
rtl/static/szp_static.sv
rtl/sva/szp_static_chk.sv
rtl/sva/szp_ram_1rw_checker.sv
rtl/sva/szp_ram_1r1w_checker.sv
rtl/sva/szp_ram_2r1w_checker.sv
rtl/sva/szp_fifo_checker.sv
rtl/sva/szp_common_bind.sv
dv/unit/static/tb_static.sv
dv/unit/static/tb_static_tiny.sv
dv/unit/static/tb_static_large.sv
