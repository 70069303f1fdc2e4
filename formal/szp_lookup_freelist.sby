[tasks]
handles_4
handles_8

[options]
mode prove

[engines]
abc pdr

[script]
handles_4: read_slang -D SYNTHESIS -G NUM_HANDLES=4 --top szp_lookup_freelist_formal szp_pkg.sv szp_ram_1r1w.sv szp_lookup_freelist.sv szp_lookup_freelist_formal.sv
handles_8: read_slang -D SYNTHESIS -G NUM_HANDLES=8 --top szp_lookup_freelist_formal szp_pkg.sv szp_ram_1r1w.sv szp_lookup_freelist.sv szp_lookup_freelist_formal.sv
prep -top szp_lookup_freelist_formal
flatten
memory_map
opt -fast
techmap
opt -fast
setundef -anyseq

[files]
../rtl/pkg/szp_pkg.sv
../rtl/common/szp_ram_1r1w.sv
../rtl/lookup/szp_lookup_freelist.sv
szp_lookup_freelist_formal.sv
