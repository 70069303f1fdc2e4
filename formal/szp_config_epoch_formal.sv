// Epoch formal harness: framers, slot issue and the configuration unit

module szp_config_epoch_formal
  import szp_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS = 2,
    parameter int unsigned NUM_ACCOUNTS = 2,
    parameter int unsigned NUM_INSTRUMENTS = 2,
    parameter int unsigned NUM_HANDLES = 8,
    parameter bit CHECK_READS = 1'b1
) (
    input logic clk,
    input logic rst,

    // Order streams
    input logic [NUM_SESSIONS-1:0] s_tvalid,
    input logic [NUM_SESSIONS-1:0][BEAT_W-1:0] s_tdata,
    input logic [NUM_SESSIONS-1:0][KEEP_W-1:0] s_tkeep,
    input logic [NUM_SESSIONS-1:0] s_tlast,
    input logic [NUM_SESSIONS-1:0] s_hold,

    // Register writes
    input logic awvalid,
    input logic [AXIL_ADDR_W-1:0] awaddr,
    input logic wvalid,
    input logic [AXIL_DATA_W-1:0] wdata,
    input logic bready,
    input logic commit_hold,
    input logic units_busy,

    // Instrument read of each order and the entry followed
    input logic [INSTRUMENT_INDEX_W-1:0] instrument_index,
    input logic [TABLE_SEL_W-1:0] track_table,
`ifdef SHORT_STAGING_HOLD
    input logic hold_extend,
`endif
    input logic track_index
);
  localparam int unsigned INSTRUMENT_READ_DELAY = 3;
  localparam int unsigned READ_LATENCY = 2;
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
  szp_readback_if slot_readback (.clk(clk));
  szp_gate_cancel_if #(.NUM_SESSIONS(NUM_SESSIONS)) gate_cancel (.clk(clk));
  szp_rec_if ord_rec[NUM_SESSIONS] (.clk(clk));
  szp_rec_if exe_rec[NUM_SESSIONS] (.clk(clk));
  szp_slot_if slot (.clk(clk));

  logic [EPOCH_W-1:0] epoch;
  logic config_busy;
  logic [NUM_SESSIONS-1:0] s_tready;
  logic [NUM_SESSIONS-1:0][SEQ_W-1:0] expected_seq;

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
    slot_readback.req_valid = 1'b0;
    slot_readback.req_table = '0;
    slot_readback.req_index = '0;
    slot_readback.req_key = '0;
    gate_cancel.offer_valid = '0;
    gate_cancel.offer_handle = '0;
    gate_cancel.offer_generation = '0;
    gate_cancel.offer_account = '0;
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
      .order_sequence(expected_seq),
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

  for (genvar session = 0; session < NUM_SESSIONS; session++) begin : g_framer
    szp_framer #(
        .KIND(FRAMER_ORDER),
        .SESSION(session)
    ) u_framer (
        .clk(clk),
        .rst(rst),
        .hold(s_hold[session] || config_busy),
        .s_tvalid(s_tvalid[session]),
        .s_tready(s_tready[session]),
        .s_tdata(s_tdata[session]),
        .s_tkeep(s_tkeep[session]),
        .s_tlast(s_tlast[session]),
        .epoch(epoch),
        .out(ord_rec[session]),
        .expected_seq(expected_seq[session]),
        .update_written(1'b0)
    );

    assign exe_rec[session].valid = 1'b0;
    assign exe_rec[session].rec = '0;
    assign exe_rec[session].reason = REASON_NONE;
    assign exe_rec[session].launch = '0;
    assign exe_rec[session].epoch = '0;
  end

  szp_issue #(
      .NUM_SESSIONS(NUM_SESSIONS)
  ) u_issue (
      .clk(clk),
      .rst(rst),
      .ord_rec(ord_rec),
      .exe_rec(exe_rec),
      .readback(slot_readback),
      .gate_cancel(gate_cancel),
      .slot(slot)
  );

  // Tie off the instrument engine, which this harness leaves out
  assign slot.command_waiting = 1'b0;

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

  // Completions seen at each order stream, and the epoch in force then
  logic [NUM_SESSIONS-1:0][2:0] beat;
  logic [NUM_SESSIONS-1:0] discarding;
  logic [NUM_SESSIONS-1:0] waiting;
  logic [NUM_SESSIONS-1:0][2:0] waiting_age;
  logic [NUM_SESSIONS-1:0][EPOCH_W-1:0] waiting_epoch;
  logic [NUM_SESSIONS-1:0] complete;
  logic [NUM_SESSIONS-1:0] issued;

  always_comb begin
    for (int s = 0; s < int'(NUM_SESSIONS); s++) begin
      complete[s] = s_tvalid[s] && s_tready[s] && !discarding[s]
          && (s_tlast[s] || beat[s] == 3'(RECORD_BEATS - 1));
      issued[s] = slot.ord_valid && slot.session == SESSION_W'(s);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < int'(NUM_SESSIONS); s++) begin
      if (rst) begin
        beat[s] <= '0;
        discarding[s] <= 1'b0;
        waiting[s] <= 1'b0;
        waiting_age[s] <= '0;
        waiting_epoch[s] <= '0;
      end else begin
        if (s_tvalid[s] && s_tready[s]) begin
          if (discarding[s]) begin
            discarding[s] <= !s_tlast[s];
          end else if (complete[s]) begin
            beat[s] <= '0;
            discarding[s] <= !s_tlast[s];
          end else begin
            beat[s] <= beat[s] + 1'b1;
          end
        end
        if (complete[s]) begin
          waiting[s] <= 1'b1;
          waiting_age[s] <= '0;
          waiting_epoch[s] <= epoch_in_force;
        end else if (issued[s]) begin
          waiting[s] <= 1'b0;
        end else if (waiting[s]) begin
          waiting_age[s] <= waiting_age[s] + 1'b1;
        end
      end
    end
  end

  // Read the limits as the checks do: account, session and global at the slot, instrument
  // three cycles later, each with the epoch the slot carries
  logic [INSTRUMENT_READ_DELAY-1:0] instrument_pending;
  logic [INSTRUMENT_READ_DELAY-1:0][EPOCH_W-1:0] instrument_epoch;
  logic [INSTRUMENT_READ_DELAY-1:0][INSTRUMENT_INDEX_W-1:0] instrument_pending_index;

  always_comb begin
    account_limits.rd_en = slot.ord_valid;
    account_limits.rd_index = slot.ord.account;
    account_limits.rd_epoch = slot.ord_epoch;
    session_limits.rd_en = slot.ord_valid;
    session_limits.rd_index = 16'(slot.session);
    session_limits.rd_epoch = slot.ord_epoch;
    static_global_limits.rd_en = slot.ord_valid;
    static_global_limits.rd_index = '0;
    static_global_limits.rd_epoch = slot.ord_epoch;
    rate_global_limits.rd_en = slot.ord_valid;
    rate_global_limits.rd_index = '0;
    rate_global_limits.rd_epoch = slot.ord_epoch;
    instrument_limits.rd_en = instrument_pending[INSTRUMENT_READ_DELAY-1];
    instrument_limits.rd_index = instrument_pending_index[INSTRUMENT_READ_DELAY-1];
    instrument_limits.rd_epoch = instrument_epoch[INSTRUMENT_READ_DELAY-1];
    instrument_limits.ahead_en = instrument_pending[INSTRUMENT_READ_DELAY-2];
    instrument_limits.ahead_index = instrument_pending_index[INSTRUMENT_READ_DELAY-2];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      instrument_pending <= '0;
    end else begin
      instrument_pending <= {instrument_pending[INSTRUMENT_READ_DELAY-2:0], slot.ord_valid};
    end
    instrument_epoch <= {instrument_epoch[INSTRUMENT_READ_DELAY-2:0], slot.ord_epoch};
    instrument_pending_index <= {instrument_pending_index[INSTRUMENT_READ_DELAY-2:0],
                                 instrument_index};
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
      for (int s = 0; s < int'(NUM_SESSIONS); s++) begin
        // Every completed record gets its slot within the slot rule, stamped with its epoch
        if (complete[s]) assert (!waiting[s] || issued[s]);
        if (waiting[s]) assert (32'(waiting_age[s]) < NUM_SESSIONS);
        if (issued[s]) begin
          assert (waiting[s]);
          assert (slot.ord_epoch == waiting_epoch[s]);
        end
      end

      // A staging write lands only after the hold of the last commit
      if (landed && commit_seen) assert (32'(since_commit) >= HOLD_END);
      if (landed) assert (stage_pending && !commit_fire);

      // A staging write is tagged with the epoch after the last commit
      if (landed) assert (u_config.access_tag == committed_count + 1'b1);

      // Every read returns the version of the epoch it carries
      for (int t = 0; t < 4 && CHECK_READS; t++) begin
        if (read_expect[t].valid) assert (read_expect[t].known);
        if (expect_q[t][READ_LATENCY-1].valid) begin
          assert (read_data[t] == expect_q[t][READ_LATENCY-1].data);
        end
      end
    end
  end

  // Invariants that make the stamp proof inductive
  localparam logic [3:0] STAGE_TAG_HIGH = 4'd4;
  localparam logic [3:0] STAGE_FETCH = 4'd5;
  localparam logic [3:0] STAGE_STORE = 4'd8;
  localparam logic [3:0] STAGE_CHECK = 4'd1;
  localparam logic [3:0] STAGE_IDLE = 4'd0;
  localparam logic [3:0] STAGE_LATCH = 4'd6;
  localparam logic [3:0] STAGE_DECIDE = 4'd7;

  logic [SINCE_W-1:0] hold_left;
  logic stage_tagged;
  logic stage_writing;
  assign hold_left = (commit_seen && 32'(since_commit) < HOLD_END) ? SINCE_W'(HOLD_END) - since_commit
      : '0;
  assign stage_writing = u_config.u_stage.writing && u_config.u_stage.state >= STAGE_CHECK
      && u_config.u_stage.state <= STAGE_STORE;
  assign stage_tagged = u_config.u_stage.writing && u_config.u_stage.state >= STAGE_FETCH
      && u_config.u_stage.state <= STAGE_STORE;

  always_comb begin
    if (started && !rst) begin
      assert (u_config.u_epoch.pending == commit_delay[COMMIT_DELAY-2:0]);
      assert (u_config.u_epoch.u_current.low_full == &u_config.u_epoch.u_current.low);
      assert (u_config.u_epoch.u_committed.low_full == &u_config.u_epoch.u_committed.low);
      assert (u_config.u_epoch.current == epoch_in_force);
      assert (u_config.u_epoch.committed == committed_count);
      assert (32'(u_config.u_epoch.hold_count) == 32'(hold_left));
      if (stage_writing) assert (stage_pending);
      if (u_config.u_stage.state == STAGE_TAG_HIGH) begin
        assert (u_config.u_stage.tag_low == {1'b0, committed_count[EPOCH_W/2-1:0]} + 1'b1);
        assert (hold_left == '0);
      end
      if (stage_tagged) begin
        assert (u_config.access_tag == committed_count + 1'b1);
        assert (hold_left == '0);
      end
    end
  end

`ifdef READ_INVARIANTS
  // Invariants for an induction of the reads
  if (CHECK_READS) begin : g_read_invariants
    // Stop committing two epochs short of the 64-bit wrap, which no run of the gate reaches
    always_comb begin
      if (committed_count >= '1 - 1'b1) assume (!(awvalid && awaddr == REG_COMMIT));
    end

    logic newest_version;
    logic table_busy;
    logic [1:0] sweep_index;
    logic [1:0][EPOCH_W-1:0] row_tag;
    logic [1:0][LIMIT_ENTRY_W-1:0] row_data;
    logic [EPOCH_W-1:0] pending_commits;

    // Follow the version that holds the newest data
    always_ff @(posedge clk) begin
      if (rst) newest_version <= 1'b0;
      else if (landed_tracked) newest_version <= u_config.access_version;
    end

    // Rows of the followed entry as the table stores them
    for (genvar v = 0; v < 2; v++) begin : g_version
      always_comb begin
        row_tag[v] = '0;
        row_data[v] = '0;
        case (tracked_table)
          TABLE_ACCOUNT: {row_tag[v], row_data[v][STORED_W[0]-1:0]}
              = u_config.u_account.g_version[v].u_ram.g_array.mem[tracked_index];
          TABLE_INSTRUMENT: {row_tag[v], row_data[v][STORED_W[1]-1:0]}
              = u_config.u_instrument.g_version[v].u_ram.g_array.mem[tracked_index];
          TABLE_SESSION: {row_tag[v], row_data[v][STORED_W[2]-1:0]}
              = u_config.u_session.g_version[v].u_ram.g_array.mem[tracked_index];
          default: {row_tag[v], row_data[v][STORED_W[3]-1:0]}
              = u_config.u_global.g_version[v].u_ram.g_array.mem[tracked_index];
        endcase
      end
    end

    always_comb begin
      case (tracked_table)
        TABLE_ACCOUNT: begin
          table_busy = u_config.u_account.init_busy;
          sweep_index = 2'(u_config.u_account.sweep_index);
        end
        TABLE_INSTRUMENT: begin
          table_busy = u_config.u_instrument.init_busy;
          sweep_index = 2'(u_config.u_instrument.sweep_index);
        end
        TABLE_SESSION: begin
          table_busy = u_config.u_session.init_busy;
          sweep_index = 2'(u_config.u_session.sweep_index);
        end
        default: begin
          table_busy = u_config.u_global.init_busy;
          sweep_index = 2'(u_config.u_global.sweep_index);
        end
      endcase
      pending_commits = '0;
      for (int i = 0; i < int'(COMMIT_DELAY) - 1; i++) begin
        pending_commits = pending_commits + EPOCH_W'(commit_delay[i]);
      end
    end

    always_comb begin
      if (started && !rst) begin
        // Epochs move in order and commits wait their boundary
        assert (committed_count == epoch_in_force + pending_commits);
        assert (committed_count >= epoch_in_force && committed_count != '1);
        if (!commit_seen) assert (committed_count == '0);
        for (int i = 0; i < int'(COMMIT_DELAY) - 1; i++) begin
          if (commit_delay[i]) assert (commit_seen && 32'(since_commit) <= i + 1);
        end

        // Both versions, newest first
        assert ((newest_data & ~stored_mask) == '0 && (older_data & ~stored_mask) == '0);
        assert (newest_tag <= committed_count + 1'b1);
        assert (older_tag <= epoch_in_force);
        if (newest_tag == '0) begin
          assert (older_tag == '0 && newest_data == '0 && older_data == '0);
          assert (!newest_version);
        end else begin
          assert (older_tag < newest_tag);
        end

        // The table holds exactly these two versions once swept
        if (table_busy) begin
          assert (newest_tag == '0);
          if (tracked_index < sweep_index) assert (row_tag == '0 && row_data == '0);
        end else begin
          assert (row_tag[newest_version] == newest_tag && row_data[newest_version] == newest_data);
          assert (row_tag[!newest_version] == older_tag && row_data[!newest_version] == older_data);
        end

        // A staged read never waits for the hold or stores
        assert (u_config.u_stage.state <= STAGE_STORE);
        if (!u_config.u_stage.writing) begin
          assert (u_config.u_stage.state == STAGE_IDLE || u_config.u_stage.state == STAGE_CHECK
                  || (u_config.u_stage.state >= STAGE_FETCH && u_config.u_stage.state < STAGE_STORE));
        end

        // Keep the registers while busy, and pass only a valid target on to the table
        assert (u_config.u_stage.busy == (u_config.u_stage.state != STAGE_IDLE));
        if (u_config.u_stage.state != STAGE_IDLE && u_config.u_stage.state != STAGE_CHECK) begin
          assert (u_config.u_stage.index_in_range);
          assert (u_config.stage_table <= 32'(TABLE_GLOBAL));
        end
        if (u_config.u_stage.state >= STAGE_LATCH && u_config.u_stage.state <= STAGE_STORE) begin
          assert (!u_config.table_busy[u_config.stage_table[TABLE_SEL_W-1:0]]);
        end

        // A write to the followed entry fetches both of its rows
        if (u_config.u_stage.writing && stage_table == tracked_table
            && stage_index == tracked_index) begin
          if (u_config.u_stage.state == STAGE_LATCH) begin
            for (int v = 0; v < 2; v++) begin
              assert (u_config.u_stage.stored_tag[tracked_table][v] == row_tag[v]);
            end
          end
          if (u_config.u_stage.state == STAGE_DECIDE) begin
            for (int v = 0; v < 2; v++) assert (u_config.u_stage.fetched_tag[v] == row_tag[v]);
          end
        end

        // A staging write in flight keeps its target and the version it chose
        if (stage_writing) begin
          assert (stage_table == u_config.stage_table[TABLE_SEL_W-1:0]);
          assert (stage_index == u_config.stage_index[0]);
          assert (stage_data == u_config.stage_entry);
        end
        if (u_config.u_stage.writing && u_config.u_stage.state == STAGE_STORE
            && stage_table == tracked_table && stage_index == tracked_index) begin
          assert (u_config.u_stage.target_version
                  == ((newest_tag == committed_count + 1'b1) ? newest_version : !newest_version));
        end

        // A read of the followed entry one cycle on already selects the expected version
        if (expect_q[TABLE_ACCOUNT][0].valid) begin
          assert (u_config.u_account.read_data == expect_q[TABLE_ACCOUNT][0].data);
        end
        if (expect_q[TABLE_INSTRUMENT][0].valid) begin
          assert (u_config.u_instrument.read_data == expect_q[TABLE_INSTRUMENT][0].data);
        end
        if (expect_q[TABLE_SESSION][0].valid) begin
          assert (u_config.u_session.read_data == expect_q[TABLE_SESSION][0].data);
        end
        if (expect_q[TABLE_GLOBAL][0].valid) begin
          assert (u_config.u_global.read_data == expect_q[TABLE_GLOBAL][0].data);
        end

        // The tables sweep together, and no record is framed until they finish
        assert (u_config.table_busy == '0 || u_config.table_busy == '1);
        assert (u_config.u_account.sweep_index == u_config.u_instrument.sweep_index);
        assert (u_config.u_account.sweep_index == u_config.u_session.sweep_index);
        assert (u_config.u_account.sweep_index == u_config.u_global.sweep_index);
        if (u_config.init_busy) begin
          assert (waiting == '0 && instrument_pending == '0);
          for (int t = 0; t < 4; t++) assert (!expect_q[t][0].valid && !expect_q[t][1].valid);
        end

        // Records waiting for their slot sit at the framer output or in the issue stage
        for (int s = 0; s < int'(NUM_SESSIONS); s++) begin
          assert (waiting[s] == (u_issue.ord_in_valid[s] || u_issue.ord_wait_valid[s]));
          assert (!(u_issue.ord_in_valid[s] && u_issue.ord_wait_valid[s]));
          if (u_issue.ord_in_valid[s]) begin
            assert (waiting_age[s] == '0 && waiting_epoch[s] == u_issue.ord_in_epoch[s]);
          end
          if (u_issue.ord_wait_valid[s]) begin
            assert (waiting_age[s] != '0 && waiting_epoch[s] == u_issue.ord_wait_epoch[s]);
          end
        end

        // Every reader in flight carries an epoch whose version is still stored
        for (int s = 0; s < int'(NUM_SESSIONS); s++) begin
          if (waiting[s]) begin
            assert (waiting_epoch[s] >= older_tag && waiting_epoch[s] <= epoch_in_force);
            if (!commit_seen || 32'(since_commit) >= COMMIT_DELAY + 1 + 32'(waiting_age[s])) begin
              assert (waiting_epoch[s] == epoch_in_force);
            end
          end
        end
        for (int i = 0; i < int'(INSTRUMENT_READ_DELAY); i++) begin
          if (instrument_pending[i]) begin
            assert (instrument_epoch[i] >= older_tag && instrument_epoch[i] <= epoch_in_force);
            if (!commit_seen || 32'(since_commit) >= COMMIT_DELAY + 3 + i) begin
              assert (instrument_epoch[i] == epoch_in_force);
            end
          end
        end
      end
    end
  end
`endif

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_tracker
    always_comb begin
      if (started && !rst) begin
        assert (g_framer[s].u_framer.beat == beat[s]);
        assert (g_framer[s].u_framer.discard == discarding[s]);
      end
    end
  end

endmodule
