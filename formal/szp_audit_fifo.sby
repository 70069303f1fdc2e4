[tasks]
small
full

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
small: read_slang -D SYNTHESIS --top szp_audit_fifo_formal szp_ram_1r1w.sv szp_fifo.sv szp_audit_fifo.sv szp_audit_fifo_formal.sv
full: read_slang -D SYNTHESIS -G BANK_DEPTH=56 -G COMMIT_DEPTH=16 -G HIGH_WATER=80 --top szp_audit_fifo_formal szp_ram_1r1w.sv szp_fifo.sv szp_audit_fifo.sv szp_audit_fifo_formal.sv
prep -top szp_audit_fifo_formal
memory_map
opt -fast

[files]
../rtl/common/szp_ram_1r1w.sv
../rtl/common/szp_fifo.sv
../rtl/audit/szp_audit_fifo.sv
szp_audit_fifo_formal.sv
