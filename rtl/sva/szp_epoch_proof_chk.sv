// Epoch stamp and limit version checks

module szp_epoch_proof_chk
  import szp_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS = 4,
    parameter int unsigned NUM_ACCOUNTS = 4096,
    parameter int unsigned NUM_INSTRUMENTS = 32768
) (
    input logic clk,
    input logic rst,

    // Order streams and their slots
    input logic [NUM_SESSIONS-1:0] s_tvalid,
    input logic [NUM_SESSIONS-1:0] s_tready,
    input logic [NUM_SESSIONS-1:0] s_tlast,
    input logic slot_ord_valid,
    input logic slot_gate_cancel,
    input logic [SESSION_W-1:0] slot_session,
    input logic [EPOCH_W-1:0] slot_epoch,

    // Register writes that move the epochs
    input logic commit,
    input logic load_low,
    input logic load_high,
    input logic [EPOCH_W/2-1:0] load_value,

    // Staging writes
    input logic stage_start,
    input logic [TABLE_SEL_W-1:0] stage_table,
    input logic [31:0] stage_index,
    input logic [LIMIT_ENTRY_W-1:0] stage_entry,
    input logic stage_busy,
    input logic access_write,
    input logic [3:0] access_grant,
    input logic [EPOCH_W-1:0] access_tag,

    // Table reads, in table order
    input logic [3:0] read_enable,
    input logic [3:0][15:0] read_index,
    input logic [3:0][EPOCH_W-1:0] read_epoch,
    input logic [3:0][LIMIT_ENTRY_W-1:0] read_data
);
  localparam int unsigned HALF_W = EPOCH_W / 2;
  localparam int unsigned HOLD_END = COMMIT_DELAY + STAGING_HOLD;
  localparam int unsigned SINCE_W = 7;
  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned STORED_W[4] = '{4 + 5 * NOTIONAL_W, $bits(instrument_limits_t), 64, 96};
  localparam int unsigned ENTRIES[4] = '{NUM_ACCOUNTS, NUM_INSTRUMENTS, NUM_SESSIONS, 1};
  localparam int unsigned MAX_ENTRIES = NUM_INSTRUMENTS > NUM_ACCOUNTS ? NUM_INSTRUMENTS
      : NUM_ACCOUNTS;
  localparam int unsigned ENTRY_W = $clog2(MAX_ENTRIES);
  localparam int unsigned READ_STAGE[4] = '{STAGE_SLOT, STAGE_LOOKUP, STAGE_SLOT, STAGE_SLOT};

  // Epoch in force and committed epoch, counted from the register writes
  logic [COMMIT_DELAY-1:0] commit_delay;
  logic [EPOCH_W-1:0] epoch_in_force;
  logic [EPOCH_W-1:0] committed;
  logic commit_seen;
  logic [SINCE_W-1:0] since_commit;

  always_ff @(posedge clk) begin
    if (rst) begin
      commit_delay <= '0;
      epoch_in_force <= '0;
      committed <= '0;
      commit_seen <= 1'b0;
      since_commit <= '0;
    end else if (load_low || load_high) begin
      commit_delay <= '0;
      if (load_low) begin
        epoch_in_force[HALF_W-1:0] <= load_value;
        committed[HALF_W-1:0] <= load_value;
      end else begin
        epoch_in_force[EPOCH_W-1:HALF_W] <= load_value;
        committed[EPOCH_W-1:HALF_W] <= load_value;
      end
    end else begin
      commit_delay <= {commit_delay[COMMIT_DELAY-2:0], commit};
      if (commit_delay[COMMIT_DELAY-2]) epoch_in_force <= epoch_in_force + 1'b1;
      if (commit) committed <= committed + 1'b1;
    end
    if (!rst) begin
      if (commit) begin
        commit_seen  <= 1'b1;
        since_commit <= SINCE_W'(1);
      end else if (since_commit != '1) begin
        since_commit <= since_commit + 1'b1;
      end
    end
  end

  // Completions at each order stream and the epoch in force then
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
      issued[s] = slot_ord_valid && !slot_gate_cancel && slot_session == SESSION_W'(s);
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
        end else if (waiting[s] && waiting_age[s] != '1) begin
          waiting_age[s] <= waiting_age[s] + 1'b1;
        end
      end
    end
  end

  // Mark the reads of a gate cancel's slot in each table
  logic [STAGE_LOOKUP:0] gate_slot;
  logic [STAGE_LOOKUP:1] gate_slot_q;
  logic [3:0] gate_read;

  assign gate_slot = {gate_slot_q, slot_ord_valid && slot_gate_cancel};

  always_ff @(posedge clk) begin
    if (rst) gate_slot_q <= '0;
    else gate_slot_q <= gate_slot[STAGE_LOOKUP-1:0];
  end

  always_comb begin
    for (int t = 0; t < 4; t++) gate_read[t] = gate_slot[READ_STAGE[t]];
  end

  // A gate cancel reads with epoch 0, which is no order's epoch once a commit has replaced
  // that version. szp_config cannot see the slots, so its checker takes these marks from here.
  always @(gate_read) u_config.u_config_chk.gate_read = gate_read;

  // Two newest versions of every entry as the staging writes made them
  logic [EPOCH_W-1:0] newest_tag[4][MAX_ENTRIES];
  logic [LIMIT_ENTRY_W-1:0] newest_data[4][MAX_ENTRIES];
  logic [EPOCH_W-1:0] older_tag[4][MAX_ENTRIES];
  logic [LIMIT_ENTRY_W-1:0] older_data[4][MAX_ENTRIES];

  logic stage_pending;
  logic [TABLE_SEL_W-1:0] pending_table;
  logic pending_in_range;
  logic [ENTRY_W-1:0] pending_index;
  logic [LIMIT_ENTRY_W-1:0] pending_data;
  logic landed;

  assign landed = access_write && |access_grant;

  always_ff @(posedge clk) begin
    if (rst) begin
      stage_pending <= 1'b0;
      for (int t = 0; t < 4; t++) begin
        for (int e = 0; e < int'(MAX_ENTRIES); e++) begin
          newest_tag[t][e] <= '0;
          newest_data[t][e] <= '0;
          older_tag[t][e] <= '0;
          older_data[t][e] <= '0;
        end
      end
    end else begin
      if (stage_start) begin
        stage_pending <= 1'b1;
        pending_table <= stage_table;
        pending_in_range <= stage_index < MAX_ENTRIES;
        pending_index <= ENTRY_W'(stage_index);
        pending_data  <= stage_entry & ((LIMIT_ENTRY_W'(1) << STORED_W[stage_table]) - 1'b1);
      end else if (!stage_busy) begin
        stage_pending <= 1'b0;
      end
      if (landed && stage_pending && pending_in_range) begin
        if (newest_tag[pending_table][pending_index] != committed + 1'b1) begin
          older_tag[pending_table][pending_index]  <= newest_tag[pending_table][pending_index];
          older_data[pending_table][pending_index] <= newest_data[pending_table][pending_index];
        end
        newest_tag[pending_table][pending_index]  <= committed + 1'b1;
        newest_data[pending_table][pending_index] <= pending_data;
      end
    end
  end

  // Expected data of each read, two cycles on
  logic [3:0] expect_valid[READ_LATENCY];
  logic [3:0][LIMIT_ENTRY_W-1:0] expect_data[READ_LATENCY];
  logic [3:0] read_known;
  logic [3:0][LIMIT_ENTRY_W-1:0] read_expected;

  always_comb begin
    for (int t = 0; t < 4; t++) begin
      logic [ENTRY_W-1:0] entry;
      entry = (t == int'(TABLE_GLOBAL)) ? '0 : ENTRY_W'(32'(read_index[t]) % ENTRIES[t]);
      read_known[t] = read_epoch[t] >= older_tag[t][entry];
      read_expected[t] = (read_epoch[t] >= newest_tag[t][entry]) ? newest_data[t][entry]
          : older_data[t][entry];
    end
  end

  always_ff @(posedge clk) begin
    expect_valid[0] <= rst ? '0 : read_enable & ~gate_read;
    expect_data[0]  <= read_expected;
    for (int stage = 1; stage < READ_LATENCY; stage++) begin
      expect_valid[stage] <= rst ? '0 : expect_valid[stage-1];
      expect_data[stage]  <= expect_data[stage-1];
    end
  end

  // Check that every order carries the epoch in force at its completion
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session
    assert property (@(posedge clk) disable iff (rst) complete[s] |-> !waiting[s] || issued[s])
    else $error("szp_epoch_proof_chk: session %0d completed a record before the last took its slot",
                s);

    assert property (@(posedge clk) disable iff (rst) waiting[s] |-> 32'(waiting_age[s]) < MAX_SESSIONS)
    else $error("szp_epoch_proof_chk: session %0d record waited past its slot", s);

    assert property (@(posedge clk) disable iff (rst) issued[s] |-> waiting[s]
        && slot_epoch == waiting_epoch[s])
    else $error("szp_epoch_proof_chk: session %0d order issued with epoch %0d, in force %0d", s,
                slot_epoch, waiting_epoch[s]);
  end

  // Check that a staging write lands only after the hold of the last commit
  assert property (@(posedge clk) disable iff (rst)
      landed |-> stage_pending && !commit && (!commit_seen || 32'(since_commit) >= HOLD_END))
  else $error("szp_epoch_proof_chk: staging write landed %0d cycles after a commit", since_commit);

  // Check that a staging write is tagged with the epoch after the last commit. An epoch load
  // while the write is pending is left out, as in the proof.
  logic load_while_pending;

  always_ff @(posedge clk) begin
    if (rst || stage_start) load_while_pending <= 1'b0;
    else if (load_low || load_high) load_while_pending <= 1'b1;
  end

  assert property (@(posedge clk) disable iff (rst)
      landed && !load_while_pending && !load_low && !load_high |-> access_tag == committed + 1'b1)
  else $error("szp_epoch_proof_chk: staging write tagged %0d, expected %0d", access_tag,
              committed + 1'b1);

  // Check that every read but a gate cancel's returns the version of the epoch it carries
  for (genvar t = 0; t < 4; t++) begin : g_table
    assert property (@(posedge clk) disable iff (rst) read_enable[t] && !gate_read[t]
        |-> read_known[t])
    else $error("szp_epoch_proof_chk: table %0d read with epoch %0d whose version was replaced", t,
                read_epoch[t]);

    assert property (@(posedge clk) disable iff (rst)
        expect_valid[READ_LATENCY-1][t] |-> read_data[t] == expect_data[READ_LATENCY-1][t])
    else $error("szp_epoch_proof_chk: table %0d returned a version other than its reader's epoch",
                t);
  end

endmodule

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
    .slot_gate_cancel(slot.ord.flags[szp_pkg::FLAG_GATE_CANCEL]),
    .slot_session    (slot.session),
    .slot_epoch      (slot.ord_epoch),
    .commit          (commit_pulse),
    .load_low        (u_config.write_epoch_low),
    .load_high       (u_config.write_epoch_high),
    .load_value      (u_config.write_data),
    .stage_start     (u_config.write_stage_command && u_config.write_data == 32'd1),
    .stage_table     (u_config.stage_table[szp_pkg::TABLE_SEL_W-1:0]),
    .stage_index     (u_config.stage_index),
    .stage_entry     (u_config.stage_entry),
    .stage_busy      (u_config.stage_busy),
    .access_write    (u_config.access_write),
    .access_grant    (u_config.access_grant),
    .access_tag      (u_config.access_tag),
    .read_enable     ({u_config.global_limits.rd_en, session_limits.rd_en, instrument_limits.rd_en,
                       account_limits.rd_en}),
    .read_index      ({u_config.global_limits.rd_index, session_limits.rd_index,
                       instrument_limits.rd_index, account_limits.rd_index}),
    .read_epoch      ({u_config.global_limits.rd_epoch, session_limits.rd_epoch,
                       instrument_limits.rd_epoch, account_limits.rd_epoch}),
    .read_data       ({u_config.global_limits.rd_data, session_limits.rd_data,
                       instrument_limits.rd_data, account_limits.rd_data})
);
