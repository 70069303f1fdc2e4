rtl/pkg/szp_pkg.sv
rtl/if/szp_axil_if.sv
rtl/if/szp_limit_read_if.sv
rtl/if/szp_cmd_if.sv
rtl/if/szp_readback_if.sv
rtl/common/szp_ram_1rw.sv
rtl/config/szp_config_version_select.sv
rtl/config/szp_config_limit_table.sv
rtl/config/szp_config_epoch_counter.sv
rtl/config/szp_config_epoch.sv
rtl/config/szp_config_tick_check.sv
rtl/config/szp_config_stage.sv
rtl/config/szp_config_regs.sv
rtl/config/szp_config.sv
rtl/sva/szp_config_chk.sv
rtl/sva/szp_ram_1rw_checker.sv
rtl/sva/szp_ram_1r1w_checker.sv
rtl/sva/szp_ram_2r1w_checker.sv
rtl/sva/szp_fifo_checker.sv
rtl/sva/szp_common_bind.sv
dv/unit/config/tb_config.sv
dv/unit/config/tb_config_tiny.sv
dv/unit/config/tb_config_small.sv
dv/unit/config/tb_config_large.sv
