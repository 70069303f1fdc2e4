[tasks]
reads_hold_3

[options]
mode bmc
depth 36

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D SHORT_STAGING_HOLD=3 --top szp_config_epoch_formal szp_pkg.sv szp_axil_if.sv szp_cmd_if.sv szp_limit_read_if.sv szp_readback_if.sv szp_rec_if.sv szp_slot_if.sv szp_gate_cancel_if.sv szp_ram_1rw.sv szp_config_tick_free.sv szp_config_version_select.sv szp_config_limit_table.sv szp_config_epoch_counter.sv szp_config_epoch_free_hold.sv szp_config_stage.sv szp_config_regs.sv szp_config.sv szp_framer.sv szp_issue.sv szp_config_epoch_formal.sv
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
szp_config_epoch_free_hold.sv
../rtl/config/szp_config_stage.sv
../rtl/config/szp_config_regs.sv
../rtl/config/szp_config.sv
../rtl/ingress/szp_framer.sv
../rtl/ingress/szp_issue.sv
szp_config_epoch_formal.sv
