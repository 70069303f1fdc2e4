[tasks]
hold_3 hold
hold_3_36 hold
hold_0 hold
hold_3_pdr hold pdr

[options]
~pdr: mode bmc
pdr: mode prove
hold_3: depth 26
hold_3_36: depth 36
hold_0: depth 24

[engines]
~pdr: smtbmc bitwuzla
pdr: abc pdr

[script]
hold_3: read_slang -D SYNTHESIS -D SHORT_STAGING_HOLD=3 -D FREE_HOLD_SOURCE=szp_config_reads_formal.hold_extend --top szp_config_reads_formal szp_pkg.sv szp_axil_if.sv szp_cmd_if.sv szp_limit_read_if.sv szp_readback_if.sv szp_ram_1rw.sv szp_config_tick_free.sv szp_config_version_select.sv szp_config_limit_table.sv szp_config_epoch_counter.sv szp_config_epoch_free_hold.sv szp_config_stage.sv szp_config_regs.sv szp_config.sv szp_config_reads_formal.sv
hold_3_36: read_slang -D SYNTHESIS -D SHORT_STAGING_HOLD=3 -D FREE_HOLD_SOURCE=szp_config_reads_formal.hold_extend --top szp_config_reads_formal szp_pkg.sv szp_axil_if.sv szp_cmd_if.sv szp_limit_read_if.sv szp_readback_if.sv szp_ram_1rw.sv szp_config_tick_free.sv szp_config_version_select.sv szp_config_limit_table.sv szp_config_epoch_counter.sv szp_config_epoch_free_hold.sv szp_config_stage.sv szp_config_regs.sv szp_config.sv szp_config_reads_formal.sv
hold_3_pdr: read_slang -D SYNTHESIS -D SHORT_STAGING_HOLD=3 -D FREE_HOLD_SOURCE=szp_config_reads_formal.hold_extend --top szp_config_reads_formal szp_pkg.sv szp_axil_if.sv szp_cmd_if.sv szp_limit_read_if.sv szp_readback_if.sv szp_ram_1rw.sv szp_config_tick_free.sv szp_config_version_select.sv szp_config_limit_table.sv szp_config_epoch_counter.sv szp_config_epoch_free_hold.sv szp_config_stage.sv szp_config_regs.sv szp_config.sv szp_config_reads_formal.sv
hold_0: read_slang -D SYNTHESIS -D SHORT_STAGING_HOLD=0 -D FREE_HOLD_SOURCE=szp_config_reads_formal.hold_extend --top szp_config_reads_formal szp_pkg.sv szp_axil_if.sv szp_cmd_if.sv szp_limit_read_if.sv szp_readback_if.sv szp_ram_1rw.sv szp_config_tick_free.sv szp_config_version_select.sv szp_config_limit_table.sv szp_config_epoch_counter.sv szp_config_epoch_free_hold.sv szp_config_stage.sv szp_config_regs.sv szp_config.sv szp_config_reads_formal.sv
prep -top szp_config_reads_formal
pdr: flatten
pdr: memory_map -formal
pdr: opt -full
pdr: techmap
pdr: opt -fast
pdr: setundef -undriven -anyseq

[files]
../rtl/pkg/szp_pkg.sv
../rtl/if/szp_axil_if.sv
../rtl/if/szp_cmd_if.sv
../rtl/if/szp_limit_read_if.sv
../rtl/if/szp_readback_if.sv
../rtl/common/szp_ram_1rw.sv
szp_config_tick_free.sv
../rtl/config/szp_config_version_select.sv
../rtl/config/szp_config_limit_table.sv
../rtl/config/szp_config_epoch_counter.sv
szp_config_epoch_free_hold.sv
../rtl/config/szp_config_stage.sv
../rtl/config/szp_config_regs.sv
../rtl/config/szp_config.sv
szp_config_reads_formal.sv
