// RAM wrappers, behavioural view
rtl/common/szp_ram_1rw.sv
rtl/common/szp_ram_1r1w.sv
rtl/common/szp_ram_2r1w.sv
rtl/sva/szp_ram_1rw_checker.sv
rtl/sva/szp_ram_1r1w_checker.sv
rtl/sva/szp_ram_2r1w_checker.sv
rtl/sva/szp_common_bind.sv
dv/unit/ram/szp_ram_bench.sv
dv/unit/ram/szp_ram_tb.sv
