// Epoch reads formal harness: the configuration unit with reads at the stamped epochs

module szp_config_reads_formal
  import szp_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS = 2,
    parameter int unsigned NUM_ACCOUNTS = 2,
    parameter int unsigned NUM_INSTRUMENTS = 2,
    parameter int unsigned NUM_HANDLES = 8
) (
    input logic clk,
    input logic rst,

    // Register writes
    input logic awvalid,
    input logic [AXIL_ADDR_W-1:0] awaddr,
    input logic wvalid,
    input logic [AXIL_DATA_W-1:0] wdata,
    input logic bready,
    input logic commit_hold,
    input logic units_busy,
`ifdef SHORT_STAGING_HOLD
    input logic hold_extend,
`endif

    // Reads: enable, index and the age of the epoch each carries
    input logic [3:0] read_enable,
    input logic [3:0][15:0] read_index,
    input logic [3:0] read_older,

    // Entry followed
    input logic [TABLE_SEL_W-1:0] track_table,
    input logic track_index
);
  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned INSTRUMENT_READ_DELAY = 3;
  localparam int unsigned HISTORY = INSTRUMENT_READ_DELAY + 2;
`ifdef SHORT_STAGING_HOLD
  localparam int unsigned HOLD_END = COMMIT_DELAY + `SHORT_STAGING_HOLD;
`else
  localparam int unsigned HOLD_END = COMMIT_DELAY + STAGING_HOLD;
`endif
  localparam int unsigned SINCE_W = 7;
  localparam int unsigned STORED_W[4] = '{
      4 + 5 * NOTIONAL_W,
      $bits(instrument_limits_t),
      64,
      96
  };

  szp_axil_if axil (.clk(clk));
  szp_limit_read_if #(.INDEX_W(16)) account_limits (.clk(clk));
  szp_limit_read_if #(.INDEX_W(16)) instrument_limits (.clk(clk));
  szp_limit_read_if #(.INDEX_W(16)) session_limits (.clk(clk));
  szp_limit_read_if #(.INDEX_W(16)) static_global_limits (.clk(clk));
  szp_limit_read_if #(.INDEX_W(16)) rate_global_limits (.clk(clk));
  szp_cmd_if instrument_command (.clk(clk));
  szp_readback_if config_readback (.clk(clk));

  logic [EPOCH_W-1:0] epoch;
  logic config_busy;

  // Register writes only; epoch loads are left out
  always_comb begin
    axil.awvalid = awvalid;
    axil.awaddr = awaddr;
    axil.wvalid = wvalid;
    axil.wdata = wdata;
    axil.wstrb = '1;
    axil.bready = bready;
    axil.arvalid = 1'b0;
    axil.araddr = '0;
    axil.rready = 1'b1;
    instrument_command.req_ready = 1'b0;
    instrument_command.resp_valid = 1'b0;
    instrument_command.resp_status = '0;
    instrument_command.resp_index = '0;
    config_readback.req_ready = 1'b0;
    config_readback.resp_valid = 1'b0;
    config_readback.resp_hit = 1'b0;
    config_readback.resp_data = '0;
  end

  always_comb begin
    if (awvalid) begin
      assume (awaddr[1:0] == 2'b00);
      assume (awaddr == REG_COMMIT || awaddr == REG_STAGE_TABLE || awaddr == REG_STAGE_INDEX
              || awaddr == REG_STAGE_CMD || awaddr[AXIL_ADDR_W-1:6] == REG_STAGE_DATA[AXIL_ADDR_W-1:6]);
    end
  end

  szp_config #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_ACCOUNTS(NUM_ACCOUNTS),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_HANDLES(NUM_HANDLES)
  ) u_config (
      .clk(clk),
      .rst(rst),
      .axil(axil),
      .account_limits(account_limits),
      .instrument_limits(instrument_limits),
      .session_limits(session_limits),
      .static_global_limits(static_global_limits),
      .rate_global_limits(rate_global_limits),
      .record_done(1'b0),
      .epoch(epoch),
      .commit(),
      .committed_epoch(),
      .commit_hold(commit_hold),
      .instrument_command(instrument_command),
      .readback(config_readback),
      .anomaly('0),
      .reference_dropped('0),
      .order_sequence('0),
      .execution_sequence('0),
      .kill_global_state(),
      .kill_session_state(),
      .kill_account_command(),
      .kill_account_kill(),
      .kill_account_index(),
      .cancel_on_disconnect(),
      .cancel_gap(),
      .kill_disconnect('0),
      .kill_busy(1'b0),
      .kill_done(1'b0),
      .kill_done_event(1'b0),
      .kill_waiting('0),
      .kill_account_waiting(1'b0),
      .units_busy(units_busy),
      .busy(config_busy),
      .irq(),
      .init_busy()
  );

  // Start in reset, and reset only there
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    assume (rst == !started);
  end

  // Epoch in force and committed epoch, counted from the register writes
  logic commit_fire;
  logic [COMMIT_DELAY-1:0] commit_delay;
  logic [EPOCH_W-1:0] epoch_in_force;
  logic [EPOCH_W-1:0] committed_count;
  logic commit_seen;
  logic [SINCE_W-1:0] since_commit;

  assign commit_fire = awvalid && axil.awready && awaddr == REG_COMMIT && !commit_hold;

  always_ff @(posedge clk) begin
    if (rst) begin
      commit_delay <= '0;
      epoch_in_force <= '0;
      committed_count <= '0;
      commit_seen <= 1'b0;
      since_commit <= '0;
    end else begin
      commit_delay <= {commit_delay[COMMIT_DELAY-2:0], commit_fire};
      if (commit_delay[COMMIT_DELAY-2]) epoch_in_force <= epoch_in_force + 1'b1;
      if (commit_fire) committed_count <= committed_count + 1'b1;
      if (commit_fire) begin
        commit_seen  <= 1'b1;
        since_commit <= SINCE_W'(1);
      end else if (since_commit != '1) begin
        since_commit <= since_commit + 1'b1;
      end
    end
  end

  // Epochs in force and finished sweeps over the last cycles, newest first
  logic [HISTORY:1][EPOCH_W-1:0] epoch_history;
  logic [HISTORY:1] ready_history;

  always_ff @(posedge clk) begin
    epoch_history <= {epoch_history[HISTORY-1:1], epoch};
    if (rst) ready_history <= '0;
    else ready_history <= {ready_history[HISTORY-1:1], !u_config.init_busy};
  end

  // Read as the stamp proof allows: a slot read carries the epoch in force one or two cycles
  // before, when its record completed, and the instrument read comes three cycles after its slot
  logic [3:0] read_valid;
  logic [3:0][EPOCH_W-1:0] read_stamp;

  always_comb begin
    for (int t = 0; t < 4; t++) begin
      if (t == int'(TABLE_INSTRUMENT)) begin
        read_valid[t] = read_enable[t] && (read_older[t] ? ready_history[HISTORY]
                                                        : ready_history[HISTORY-1]);
        read_stamp[t] = read_older[t] ? epoch_history[HISTORY] : epoch_history[HISTORY-1];
      end else begin
        read_valid[t] = read_enable[t] && (read_older[t] ? ready_history[2] : ready_history[1]);
        read_stamp[t] = read_older[t] ? epoch_history[2] : epoch_history[1];
      end
    end
    account_limits.rd_en = read_valid[TABLE_ACCOUNT];
    account_limits.rd_index = read_index[TABLE_ACCOUNT];
    account_limits.rd_epoch = read_stamp[TABLE_ACCOUNT];
    instrument_limits.rd_en = read_valid[TABLE_INSTRUMENT];
    instrument_limits.rd_index = read_index[TABLE_INSTRUMENT];
    instrument_limits.rd_epoch = read_stamp[TABLE_INSTRUMENT];
    session_limits.rd_en = read_valid[TABLE_SESSION];
    session_limits.rd_index = read_index[TABLE_SESSION] % 16'(NUM_SESSIONS);
    session_limits.rd_epoch = read_stamp[TABLE_SESSION];
    static_global_limits.rd_en = read_valid[TABLE_GLOBAL];
    static_global_limits.rd_index = '0;
    static_global_limits.rd_epoch = read_stamp[TABLE_GLOBAL];
    rate_global_limits.rd_en = read_valid[TABLE_GLOBAL];
    rate_global_limits.rd_index = '0;
    rate_global_limits.rd_epoch = read_stamp[TABLE_GLOBAL];
  end

  // One entry followed: its two newest versions as the staging writes made them
  logic [TABLE_SEL_W-1:0] tracked_table;
  logic tracked_index;
  logic [EPOCH_W-1:0] newest_tag;
  logic [LIMIT_ENTRY_W-1:0] newest_data;
  logic [EPOCH_W-1:0] older_tag;
  logic [LIMIT_ENTRY_W-1:0] older_data;

  logic stage_started;
  logic stage_pending;
  logic [TABLE_SEL_W-1:0] stage_table;
  logic stage_index;
  logic [LIMIT_ENTRY_W-1:0] stage_data;
  logic landed;
  logic landed_tracked;
  logic [LIMIT_ENTRY_W-1:0] stored_mask;

  always_ff @(posedge clk) begin
    if (!started) begin
      tracked_table <= track_table;
      tracked_index <= track_index;
    end
  end

  always_comb begin
    stored_mask = '0;
    for (int t = 0; t < 4; t++) begin
      if (tracked_table == TABLE_SEL_W'(t)) stored_mask = (LIMIT_ENTRY_W'(1) << STORED_W[t]) - 1'b1;
    end
  end

  // A staging write takes the window as it stands at the command
  assign stage_started = awvalid && axil.awready && awaddr == REG_STAGE_CMD && wdata == 32'd1
      && !u_config.stage_busy;
  assign landed = u_config.access_write && |(u_config.access_grant);
  assign landed_tracked = landed && stage_table == tracked_table && stage_index == tracked_index;

  always_ff @(posedge clk) begin
    if (rst) begin
      stage_pending <= 1'b0;
      newest_tag <= '0;
      newest_data <= '0;
      older_tag <= '0;
      older_data <= '0;
    end else begin
      if (stage_started) begin
        stage_pending <= 1'b1;
        stage_table <= u_config.stage_table[TABLE_SEL_W-1:0];
        stage_index <= u_config.stage_index[0];
        stage_data <= u_config.stage_entry;
      end else if (landed) begin
        stage_pending <= 1'b0;
      end
      if (landed_tracked) begin
        if (newest_tag != committed_count + 1'b1) begin
          older_tag  <= newest_tag;
          older_data <= newest_data;
        end
        newest_tag  <= committed_count + 1'b1;
        newest_data <= stage_data & stored_mask;
      end
    end
  end

  // Expected data of each read, two cycles on
  typedef struct packed {
    logic valid;
    logic known;
    logic [LIMIT_ENTRY_W-1:0] data;
  } expect_t;

  expect_t read_expect[4];
  expect_t expect_q[4][READ_LATENCY];
  logic [3:0] read_now;
  logic [3:0][EPOCH_W-1:0] read_epoch;
  logic [3:0] read_tracked;

  always_comb begin
    read_now = {rate_global_limits.rd_en, session_limits.rd_en, instrument_limits.rd_en,
                account_limits.rd_en};
    read_epoch = {rate_global_limits.rd_epoch, session_limits.rd_epoch,
                  instrument_limits.rd_epoch, account_limits.rd_epoch};
    read_tracked[TABLE_ACCOUNT] = tracked_table == TABLE_ACCOUNT
        && account_limits.rd_index[0] == tracked_index;
    read_tracked[TABLE_INSTRUMENT] = tracked_table == TABLE_INSTRUMENT
        && instrument_limits.rd_index[0] == tracked_index;
    read_tracked[TABLE_SESSION] = tracked_table == TABLE_SESSION
        && session_limits.rd_index[0] == tracked_index;
    read_tracked[TABLE_GLOBAL] = tracked_table == TABLE_GLOBAL && !tracked_index;
    for (int t = 0; t < 4; t++) begin
      read_expect[t].valid = read_now[t] && read_tracked[t];
      read_expect[t].known = read_epoch[t] >= older_tag;
      read_expect[t].data = (read_epoch[t] >= newest_tag) ? newest_data : older_data;
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < 4; t++) begin
      expect_q[t][0] <= rst ? '0 : read_expect[t];
      expect_q[t][1] <= rst ? '0 : expect_q[t][0];
    end
  end

  logic [3:0][LIMIT_ENTRY_W-1:0] read_data;
  assign read_data = {rate_global_limits.rd_data, session_limits.rd_data,
                      instrument_limits.rd_data, account_limits.rd_data};

  // Properties
  always_comb begin
    if (started && !rst) begin
      // A staging write lands only after the hold of the last commit
      if (landed && commit_seen) assert (32'(since_commit) >= HOLD_END);
      if (landed) assert (stage_pending && !commit_fire);

      // A staging write is tagged with the epoch after the last commit
      if (landed) assert (u_config.access_tag == committed_count + 1'b1);

      // Every read returns the version of the epoch it carries
      for (int t = 0; t < 4; t++) begin
        if (read_expect[t].valid) assert (read_expect[t].known);
        if (expect_q[t][READ_LATENCY-1].valid) begin
          assert (read_data[t] == expect_q[t][READ_LATENCY-1].data);
        end
      end
    end
  end

endmodule
