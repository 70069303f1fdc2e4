[tasks]
stamp
reads
reads_induction

[options]
stamp: mode prove
stamp: depth 10
reads: mode bmc
reads: depth 20
reads_induction: mode prove
reads_induction: depth 2

[engines]
stamp: smtbmc yices
reads: smtbmc bitwuzla
reads_induction: smtbmc yices

[script]
stamp: read_slang -D SYNTHESIS -G CHECK_READS=0 --top szp_config_epoch_formal szp_pkg.sv szp_axil_if.sv szp_cmd_if.sv szp_limit_read_if.sv szp_readback_if.sv szp_rec_if.sv szp_slot_if.sv szp_gate_cancel_if.sv szp_ram_1rw.sv szp_config_tick_free.sv szp_config_version_select.sv szp_config_limit_table.sv szp_config_epoch_counter.sv szp_config_epoch.sv szp_config_stage.sv szp_config_regs.sv szp_config.sv szp_framer.sv szp_issue.sv szp_config_epoch_formal.sv
reads: read_slang -D SYNTHESIS --top szp_config_epoch_formal szp_pkg.sv szp_axil_if.sv szp_cmd_if.sv szp_limit_read_if.sv szp_readback_if.sv szp_rec_if.sv szp_slot_if.sv szp_gate_cancel_if.sv szp_ram_1rw.sv szp_config_tick_free.sv szp_config_version_select.sv szp_config_limit_table.sv szp_config_epoch_counter.sv szp_config_epoch.sv szp_config_stage.sv szp_config_regs.sv szp_config.sv szp_framer.sv szp_issue.sv szp_config_epoch_formal.sv
reads_induction: read_slang -D SYNTHESIS -D READ_INVARIANTS --top szp_config_epoch_formal szp_pkg.sv szp_axil_if.sv szp_cmd_if.sv szp_limit_read_if.sv szp_readback_if.sv szp_rec_if.sv szp_slot_if.sv szp_gate_cancel_if.sv szp_ram_1rw.sv szp_config_tick_free.sv szp_config_version_select.sv szp_config_limit_table.sv szp_config_epoch_counter.sv szp_config_epoch.sv szp_config_stage.sv szp_config_regs.sv szp_config.sv szp_framer.sv szp_issue.sv szp_config_epoch_formal.sv
prep -top szp_config_epoch_formal

[files]
../rtl/pkg/szp_pkg.sv
../rtl/if/szp_axil_if.sv
../rtl/if/szp_cmd_if.sv
../rtl/if/szp_limit_read_if.sv
../rtl/if/szp_readback_if.sv
../rtl/if/szp_rec_if.sv
../rtl/if/szp_slot_if.sv
../rtl/kill/szp_gate_cancel_if.sv
../rtl/common/szp_ram_1rw.sv
szp_config_tick_free.sv
../rtl/config/szp_config_version_select.sv
../rtl/config/szp_config_limit_table.sv
../rtl/config/szp_config_epoch_counter.sv
../rtl/config/szp_config_epoch.sv
../rtl/config/szp_config_stage.sv
../rtl/config/szp_config_regs.sv
../rtl/config/szp_config.sv
../rtl/ingress/szp_framer.sv
../rtl/ingress/szp_issue.sv
szp_config_epoch_formal.sv
