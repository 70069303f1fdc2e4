[tasks]
flop_4 flop
flop_5 flop
ram_4 ram
ram_5 ram

[options]
mode prove

[engines]
abc pdr

[script]
flop_4: read_slang -D SYNTHESIS -G DEPTH=4 -G USE_RAM=0 --top szp_fifo_formal szp_fifo.sv szp_ram_1r1w.sv szp_fifo_formal.sv
flop_5: read_slang -D SYNTHESIS -G DEPTH=5 -G USE_RAM=0 --top szp_fifo_formal szp_fifo.sv szp_ram_1r1w.sv szp_fifo_formal.sv
ram_4: read_slang -D SYNTHESIS -G DEPTH=4 -G USE_RAM=1 --top szp_fifo_formal szp_fifo.sv szp_ram_1r1w.sv szp_fifo_formal.sv
ram_5: read_slang -D SYNTHESIS -G DEPTH=5 -G USE_RAM=1 --top szp_fifo_formal szp_fifo.sv szp_ram_1r1w.sv szp_fifo_formal.sv
prep -top szp_fifo_formal

[files]
../rtl/common/szp_fifo.sv
../rtl/common/szp_ram_1r1w.sv
szp_fifo_formal.sv
