[tasks]
handles_4
handles_5

[options]
mode prove

[engines]
abc pdr

[script]
handles_4: read_slang -D SYNTHESIS -G NUM_HANDLES=4 --top szp_order_free_list_formal szp_pkg.sv szp_ram_1r1w.sv szp_order_free_list.sv szp_order_free_list_formal.sv
handles_5: read_slang -D SYNTHESIS -G NUM_HANDLES=5 --top szp_order_free_list_formal szp_pkg.sv szp_ram_1r1w.sv szp_order_free_list.sv szp_order_free_list_formal.sv
prep -top szp_order_free_list_formal

[files]
../rtl/pkg/szp_pkg.sv
../rtl/common/szp_ram_1r1w.sv
../rtl/order/szp_order_free_list.sv
szp_order_free_list_formal.sv
