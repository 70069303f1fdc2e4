// Configuration registers, limit tables and epochs

module szp_config
  import szp_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS = 4,
    parameter int unsigned NUM_ACCOUNTS = 4096,
    parameter int unsigned NUM_INSTRUMENTS = 32768,
    parameter int unsigned NUM_HANDLES = 65536
) (
    input logic clk,
    input logic rst,

    szp_axil_if.slave axil,

    szp_limit_read_if.table_port account_limits,
    szp_limit_read_if.table_port instrument_limits,
    szp_limit_read_if.table_port session_limits,
    szp_limit_read_if.table_port static_global_limits,
    szp_limit_read_if.table_port rate_global_limits,

    input logic record_done,
    output logic [EPOCH_W-1:0] epoch,
    output logic commit,
    output logic [EPOCH_FIELD_W-1:0] committed_epoch,
    input logic commit_hold,

    szp_cmd_if.requester instrument_command,
    szp_readback_if.requester readback,

    input logic [ANOMALY_W-1:0] anomaly,
    input logic [31:0] reference_dropped,
    input logic [NUM_SESSIONS-1:0][SEQ_W-1:0] order_sequence,
    input logic [NUM_SESSIONS-1:0][SEQ_W-1:0] execution_sequence,

    output logic kill_global_state,
    output logic [NUM_SESSIONS-1:0] kill_session_state,
    output logic kill_account_command,
    output logic kill_account_kill,
    output logic [$clog2(NUM_ACCOUNTS)-1:0] kill_account_index,
    output logic [NUM_SESSIONS-1:0] cancel_on_disconnect,
    output logic [NUM_SESSIONS-1:0][15:0] cancel_gap,
    input logic [NUM_SESSIONS-1:0] kill_disconnect,
    input logic kill_busy,
    input logic kill_done,
    input logic kill_done_event,
    input logic [NUM_SESSIONS-1:0] kill_waiting,
    input logic kill_account_waiting,
    input logic [3:0] kill_accounts_waiting,

    input  logic units_busy,
    output logic busy,
    output logic irq,
    output logic init_busy
);
  localparam int unsigned WORD_W = AXIL_DATA_W;
  localparam int unsigned ACCOUNT_STORED_W = 4 + 5 * NOTIONAL_W;
  localparam int unsigned INSTRUMENT_STORED_W = $bits(instrument_limits_t);
  localparam int unsigned SESSION_STORED_W = 64;
  localparam int unsigned GLOBAL_STORED_W = 96;
  localparam int unsigned ACCOUNT_ADDR_W = (NUM_ACCOUNTS < 2) ? 1 : $clog2(NUM_ACCOUNTS);
  localparam int unsigned INSTRUMENT_ADDR_W = (NUM_INSTRUMENTS < 2) ? 1 : $clog2(NUM_INSTRUMENTS);
  localparam int unsigned SESSION_ADDR_W = (NUM_SESSIONS < 2) ? 1 : $clog2(NUM_SESSIONS);

  // Register writes that reach the tables
  logic write_epoch_low;
  logic write_epoch_high;
  logic write_commit;
  logic write_stage_table;
  logic write_stage_index;
  logic write_stage_data;
  logic write_stage_command;
  logic [3:0] write_data_word;
  logic [WORD_W-1:0] write_data;

  // Staging window
  logic [31:0] stage_table;
  logic [31:0] stage_index;
  logic [LIMIT_ENTRY_W-1:0] stage_entry;

  // Epochs
  logic [EPOCH_W-1:0] committed;
  logic staging_hold;

  // Staging engine and tables
  logic stage_busy;
  logic [3:0] stage_error;
  logic stage_result_valid;
  logic [LIMIT_ENTRY_W-1:0] stage_result;
  logic [3:0] access_request;
  logic access_write;
  logic access_version;
  logic [EPOCH_W-1:0] access_tag;
  logic [3:0] access_grant;
  logic [EPOCH_W-1:0] stored_tag[4][2];
  logic [LIMIT_ENTRY_W-1:0] stored_data[4][2];
  logic [3:0] table_busy;

  // Tables read ahead by their reader, from register copies
  localparam logic [3:0] TABLES_AHEAD = 4'b0010;

  szp_limit_read_if #(.INDEX_W(16)) global_limits (.clk(clk));

  assign init_busy = |table_busy;
  assign busy = init_busy || units_busy;

  // Register file
  szp_config_regs #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_ACCOUNTS(NUM_ACCOUNTS),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_HANDLES(NUM_HANDLES)
  ) u_regs (
      .clk(clk),
      .rst(rst),
      .axil(axil),
      .instrument_command(instrument_command),
      .readback(readback),
      .record_done(record_done),
      .commit_hold(commit_hold),
      .busy(busy),
      .write_epoch_low(write_epoch_low),
      .write_epoch_high(write_epoch_high),
      .write_commit(write_commit),
      .write_stage_table(write_stage_table),
      .write_stage_index(write_stage_index),
      .write_stage_data(write_stage_data),
      .write_stage_command(write_stage_command),
      .write_data_word(write_data_word),
      .write_data(write_data),
      .committed(committed),
      .stage_table(stage_table),
      .stage_index(stage_index),
      .stage_entry(stage_entry),
      .stage_busy(stage_busy),
      .stage_error(stage_error),
      .anomaly(anomaly),
      .reference_dropped(reference_dropped),
      .order_sequence(order_sequence),
      .execution_sequence(execution_sequence),
      .kill_global_state(kill_global_state),
      .kill_session_state(kill_session_state),
      .kill_account_command(kill_account_command),
      .kill_account_kill(kill_account_kill),
      .kill_account_index(kill_account_index),
      .cancel_on_disconnect(cancel_on_disconnect),
      .cancel_gap(cancel_gap),
      .kill_disconnect(kill_disconnect),
      .kill_busy(kill_busy),
      .kill_done(kill_done),
      .kill_done_event(kill_done_event),
      .kill_waiting(kill_waiting),
      .kill_account_waiting(kill_account_waiting),
      .kill_accounts_waiting(kill_accounts_waiting),
      .irq(irq)
  );

  assign commit = write_commit;
  assign committed_epoch = committed[EPOCH_FIELD_W-1:0];

  // Epoch counters
  szp_config_epoch u_epoch (
      .clk(clk),
      .rst(rst),
      .commit(write_commit),
      .load_low(write_epoch_low),
      .load_high(write_epoch_high),
      .load_value(write_data),
      .committed(committed),
      .current(epoch),
      .hold(staging_hold)
  );

  // Staging window
  always_ff @(posedge clk) begin
    if (rst) begin
      stage_table <= '0;
      stage_index <= '0;
      stage_entry <= '0;
    end else begin
      if (write_stage_table) stage_table <= write_data;
      if (write_stage_index) stage_index <= write_data;
      if (write_stage_data) stage_entry[write_data_word*WORD_W+:WORD_W] <= write_data;
      if (stage_result_valid) stage_entry <= stage_result;
    end
  end

  szp_config_stage #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_ACCOUNTS(NUM_ACCOUNTS),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .TABLES_AHEAD(TABLES_AHEAD)
  ) u_stage (
      .clk(clk),
      .rst(rst),
      .start_write(write_stage_command && write_data == 32'd1),
      .start_read(write_stage_command && write_data == 32'd2),
      .table_select(stage_table),
      .index(stage_index),
      .entry(stage_entry),
      .busy(stage_busy),
      .error(stage_error),
      .result_valid(stage_result_valid),
      .result(stage_result),
      .committed(committed),
      .commit(write_commit),
      .hold(staging_hold),
      .access_request(access_request),
      .access_write(access_write),
      .access_version(access_version),
      .access_tag(access_tag),
      .access_grant(access_grant),
      .stored_tag(stored_tag),
      .stored_data(stored_data)
  );

  // Limit tables
  szp_config_limit_table #(
      .DEPTH(NUM_ACCOUNTS),
      .STORED_W(ACCOUNT_STORED_W)
  ) u_account (
      .clk(clk),
      .rst(rst),
      .read(account_limits),
      .access_request(access_request[TABLE_ACCOUNT]),
      .access_write(access_write),
      .access_index(stage_index[ACCOUNT_ADDR_W-1:0]),
      .access_version(access_version),
      .access_tag(access_tag),
      .access_data(stage_entry[ACCOUNT_STORED_W-1:0]),
      .access_grant(access_grant[TABLE_ACCOUNT]),
      .stored_tag(stored_tag[TABLE_ACCOUNT]),
      .stored_data(stored_data[TABLE_ACCOUNT]),
      .init_busy(table_busy[TABLE_ACCOUNT])
  );

  szp_config_limit_table #(
      .DEPTH(NUM_INSTRUMENTS),
      .STORED_W(INSTRUMENT_STORED_W),
      .READ_AHEAD(TABLES_AHEAD[TABLE_INSTRUMENT])
  ) u_instrument (
      .clk(clk),
      .rst(rst),
      .read(instrument_limits),
      .access_request(access_request[TABLE_INSTRUMENT]),
      .access_write(access_write),
      .access_index(stage_index[INSTRUMENT_ADDR_W-1:0]),
      .access_version(access_version),
      .access_tag(access_tag),
      .access_data(stage_entry[INSTRUMENT_STORED_W-1:0]),
      .access_grant(access_grant[TABLE_INSTRUMENT]),
      .stored_tag(stored_tag[TABLE_INSTRUMENT]),
      .stored_data(stored_data[TABLE_INSTRUMENT]),
      .init_busy(table_busy[TABLE_INSTRUMENT])
  );

  szp_config_limit_table #(
      .DEPTH(NUM_SESSIONS),
      .STORED_W(SESSION_STORED_W)
  ) u_session (
      .clk(clk),
      .rst(rst),
      .read(session_limits),
      .access_request(access_request[TABLE_SESSION]),
      .access_write(access_write),
      .access_index(stage_index[SESSION_ADDR_W-1:0]),
      .access_version(access_version),
      .access_tag(access_tag),
      .access_data(stage_entry[SESSION_STORED_W-1:0]),
      .access_grant(access_grant[TABLE_SESSION]),
      .stored_tag(stored_tag[TABLE_SESSION]),
      .stored_data(stored_data[TABLE_SESSION]),
      .init_busy(table_busy[TABLE_SESSION])
  );

  // Share the global entry between the static checks and the rate buckets
  assign global_limits.rd_en = static_global_limits.rd_en || rate_global_limits.rd_en;
  assign global_limits.rd_index = '0;
  assign global_limits.ahead_en = 1'b0;
  assign global_limits.ahead_index = '0;
  assign global_limits.rd_epoch = rate_global_limits.rd_en ? rate_global_limits.rd_epoch
      : static_global_limits.rd_epoch;
  assign static_global_limits.rd_data = global_limits.rd_data;
  assign rate_global_limits.rd_data = global_limits.rd_data;

  szp_config_limit_table #(
      .DEPTH(1),
      .STORED_W(GLOBAL_STORED_W)
  ) u_global (
      .clk(clk),
      .rst(rst),
      .read(global_limits),
      .access_request(access_request[TABLE_GLOBAL]),
      .access_write(access_write),
      .access_index(1'b0),
      .access_version(access_version),
      .access_tag(access_tag),
      .access_data(stage_entry[GLOBAL_STORED_W-1:0]),
      .access_grant(access_grant[TABLE_GLOBAL]),
      .stored_tag(stored_tag[TABLE_GLOBAL]),
      .stored_data(stored_data[TABLE_GLOBAL]),
      .init_busy(table_busy[TABLE_GLOBAL])
  );

endmodule
