// FIFO, 3 entries of 12 bits, RAM storage
-GDEPTH=3
-GWIDTH=12
-GUSE_RAM=1
rtl/common/szp_ram_1r1w.sv
rtl/common/szp_fifo.sv
rtl/sva/szp_ram_1rw_checker.sv
rtl/sva/szp_ram_1r1w_checker.sv
rtl/sva/szp_ram_2r1w_checker.sv
rtl/sva/szp_fifo_checker.sv
rtl/sva/szp_common_bind.sv
dv/unit/fifo/szp_fifo_tb.sv
