// FIFO, 5 entries of 8 bits, flop storage
-GDEPTH=5
-GWIDTH=8
-GUSE_RAM=0
rtl/common/szp_ram_1r1w.sv
rtl/common/szp_fifo.sv
rtl/sva/szp_ram_1rw_checker.sv
rtl/sva/szp_ram_1r1w_checker.sv
rtl/sva/szp_ram_2r1w_checker.sv
rtl/sva/szp_fifo_checker.sv
rtl/sva/szp_common_bind.sv
dv/unit/fifo/szp_fifo_tb.sv
