// Common checker binds

bind szp_ram_1rw szp_ram_1rw_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ram_1rw_checker (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata),
    .rdata(rdata)
);

bind szp_ram_1r1w szp_ram_1r1w_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ram_1r1w_checker (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data)
);

bind szp_ram_2r1w szp_ram_2r1w_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ram_2r1w_checker (
    .clk      (clk),
    .rd_en_a  (rd_en_a),
    .rd_addr_a(rd_addr_a),
    .rd_data_a(rd_data_a),
    .rd_en_b  (rd_en_b),
    .rd_addr_b(rd_addr_b),
    .rd_data_b(rd_data_b),
    .wr_en    (wr_en),
    .wr_addr  (wr_addr),
    .wr_data  (wr_data)
);

bind szp_fifo szp_fifo_checker #(
    .DEPTH  (DEPTH),
    .USE_RAM(USE_RAM)
) u_fifo_checker (
    .clk  (clk),
    .rst  (rst),
    .push (push),
    .full (full),
    .pop  (pop),
    .empty(empty),
    .count(count)
);

bind szp_exposure szp_exposure_proof_chk #(
    .NUM_ACCOUNTS(NUM_ACCOUNTS)
) u_exposure_proof_chk (
    .clk                 (clk),
    .rst                 (rst),
    .init_busy           (init_busy),
    .ord_valid           (slot.ord_valid),
    .ord_reason          (slot.ord_reason),
    .ord_account         (slot.ord.account),
    .exe_valid           (slot.exe_valid),
    .exe_reason          (slot.exe_reason),
    .exe_account         (slot.exe.account),
    .exe_type            (slot.exe.msg_type),
    .exe_side            (slot.exe.side),
    .fill_notional       (fill_notional),
    .risk_check          (order_ctx.risk_check),
    .order_sell          (order_ctx.sell),
    .reserve_delta       (order_ctx.reserve_delta),
    .exec_apply          (exec_delta.apply),
    .exec_sell           (exec_delta.sell),
    .release_notional    (exec_delta.release_notional),
    .release_alt_on      (exec_delta.release_alt_on),
    .release_notional_alt(exec_delta.release_notional_alt),
    .ord_accept          (ledger.ord_accept),
    .order_write         (ledger_event.order_account),
    .order_index         (stage_q[WINDOW].ord_account[ACCOUNT_INDEX_W-1:0]),
    .order_data          (ledger_event.account_order),
    .exec_write          (ledger_event.exec_account),
    .exec_index          (stage_q[WINDOW].exe_account[ACCOUNT_INDEX_W-1:0]),
    .exec_data           (ledger_event.account_exec)
);

bind szp_gate szp_epoch_proof_chk #(
    .NUM_SESSIONS   (NUM_SESSIONS),
    .NUM_ACCOUNTS   (NUM_ACCOUNTS),
    .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
) u_epoch_proof_chk (
    .clk             (clk),
    .rst             (rst),
    .s_tvalid        (s_ord_tvalid),
    .s_tready        (s_ord_tready),
    .s_tlast         (s_ord_tlast),
    .slot_ord_valid  (slot.ord_valid),
    .slot_gate_cancel(slot.ord.flags[FLAG_GATE_CANCEL]),
    .slot_session    (slot.session),
    .slot_epoch      (slot.ord_epoch),
    .commit          (commit_pulse),
    .load_low        (u_config.write_epoch_low),
    .load_high       (u_config.write_epoch_high),
    .load_value      (u_config.write_data),
    .stage_start     (u_config.write_stage_command && u_config.write_data == 32'd1),
    .stage_table     (u_config.stage_table[TABLE_SEL_W-1:0]),
    .stage_index     (u_config.stage_index),
    .stage_entry     (u_config.stage_entry),
    .stage_busy      (u_config.stage_busy),
    .access_write    (u_config.access_write),
    .access_grant    (u_config.access_grant),
    .read_enable     ({u_config.global_limits.rd_en, session_limits.rd_en, instrument_limits.rd_en,
                       account_limits.rd_en}),
    .read_index      ({u_config.global_limits.rd_index, session_limits.rd_index,
                       instrument_limits.rd_index, account_limits.rd_index}),
    .read_epoch      ({u_config.global_limits.rd_epoch, session_limits.rd_epoch,
                       instrument_limits.rd_epoch, account_limits.rd_epoch}),
    .read_data       ({u_config.global_limits.rd_data, session_limits.rd_data,
                       instrument_limits.rd_data, account_limits.rd_data})
);
