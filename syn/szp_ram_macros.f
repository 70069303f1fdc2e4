// RAM macro view, synthesis and the RAM macro test only
+define+SZP_SYNTH_MACROS
rtl/common/szp_ram_copy.sv
rtl/common/szp_ram_1rw_macro.sv
rtl/common/szp_ram_1r1w_macro.sv
