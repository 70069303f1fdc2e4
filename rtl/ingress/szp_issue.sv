// Slot issue

module szp_issue
  import szp_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS = 4
) (
    input logic                    clk,
    input logic                    rst,
          szp_rec_if.issue         ord_rec    [NUM_SESSIONS],
          szp_rec_if.issue         exe_rec    [NUM_SESSIONS],
          szp_readback_if.injector readback,
          szp_gate_cancel_if.issue gate_cancel,
          szp_slot_if.issue        slot
);

  localparam int unsigned SLOT_W = (NUM_SESSIONS > 1) ? $clog2(NUM_SESSIONS) : 1;
  localparam logic [SLOT_W-1:0] LAST_SESSION = SLOT_W'(NUM_SESSIONS - 1);

  if (NUM_SESSIONS < 1 || NUM_SESSIONS > MAX_SESSIONS) begin : g_bad_sessions
    $error("szp_issue: NUM_SESSIONS %0d out of range", NUM_SESSIONS);
  end

  logic       [      SLOT_W-1:0]               slot_session;

  // Framer outputs, one per lane and session
  logic       [NUM_SESSIONS-1:0]               ord_in_valid;
  logic       [NUM_SESSIONS-1:0][RECORD_W-1:0] ord_in_rec;
  reason_e    [NUM_SESSIONS-1:0]               ord_in_reason;
  logic       [NUM_SESSIONS-1:0][ STAMP_W-1:0] ord_in_launch;
  logic       [NUM_SESSIONS-1:0][ EPOCH_W-1:0] ord_in_epoch;
  logic       [NUM_SESSIONS-1:0]               exe_in_valid;
  logic       [NUM_SESSIONS-1:0][RECORD_W-1:0] exe_in_rec;
  reason_e    [NUM_SESSIONS-1:0]               exe_in_reason;
  logic       [NUM_SESSIONS-1:0][ STAMP_W-1:0] exe_in_launch;
  logic       [NUM_SESSIONS-1:0]               ord_in_ahead;
  logic       [NUM_SESSIONS-1:0]               exe_in_ahead;

  // Records waiting for their slot
  logic       [NUM_SESSIONS-1:0]               ord_wait_valid;
  logic       [NUM_SESSIONS-1:0][RECORD_W-1:0] ord_wait_rec;
  reason_e    [NUM_SESSIONS-1:0]               ord_wait_reason;
  logic       [NUM_SESSIONS-1:0][ STAMP_W-1:0] ord_wait_launch;
  logic       [NUM_SESSIONS-1:0][ EPOCH_W-1:0] ord_wait_epoch;
  logic       [NUM_SESSIONS-1:0]               exe_wait_valid;
  logic       [NUM_SESSIONS-1:0][RECORD_W-1:0] exe_wait_rec;
  reason_e    [NUM_SESSIONS-1:0]               exe_wait_reason;
  logic       [NUM_SESSIONS-1:0][ STAMP_W-1:0] exe_wait_launch;
  logic                                        ord_issue;
  logic                                        exe_issue;
  logic                                        cancel_issue;
  logic                                        readback_first;
  order_rec_t                                  cancel_rec;
  order_rec_t                                  client_rec;

  // Step the slot session
  always_ff @(posedge clk) begin
    if (rst || slot_session == LAST_SESSION) begin
      slot_session <= '0;
    end else begin
      slot_session <= slot_session + 1'b1;
    end
  end

  // Flatten the framer interfaces
  for (genvar session = 0; session < NUM_SESSIONS; session++) begin : g_input
    assign ord_in_valid[session]  = ord_rec[session].valid;
    assign ord_in_rec[session]    = ord_rec[session].rec;
    assign ord_in_reason[session] = ord_rec[session].reason;
    assign ord_in_launch[session] = ord_rec[session].launch;
    assign ord_in_epoch[session]  = ord_rec[session].epoch;
    assign exe_in_valid[session]  = exe_rec[session].valid;
    assign exe_in_rec[session]    = exe_rec[session].rec;
    assign exe_in_reason[session] = exe_rec[session].reason;
    assign exe_in_launch[session] = exe_rec[session].launch;
    assign ord_in_ahead[session]  = ord_rec[session].ahead;
    assign exe_in_ahead[session]  = exe_rec[session].ahead;
  end

  // Hold records that arrive outside their slot
  for (genvar session = 0; session < NUM_SESSIONS; session++) begin : g_wait
    logic in_slot;
    assign in_slot = slot_session == SLOT_W'(session);

    always_ff @(posedge clk) begin
      if (rst) begin
        ord_wait_valid[session] <= 1'b0;
        exe_wait_valid[session] <= 1'b0;
      end else begin
        ord_wait_valid[session] <= ord_in_valid[session] && !in_slot ||
            ord_wait_valid[session] && !in_slot;
        exe_wait_valid[session] <= exe_in_valid[session] && !in_slot ||
            exe_wait_valid[session] && !in_slot;
      end
    end

    always_ff @(posedge clk) begin
      if (ord_in_valid[session] && !in_slot) begin
        ord_wait_rec[session]    <= ord_in_rec[session];
        ord_wait_reason[session] <= ord_in_reason[session];
        ord_wait_launch[session] <= ord_in_launch[session];
        ord_wait_epoch[session]  <= ord_in_epoch[session];
      end
      if (exe_in_valid[session] && !in_slot) begin
        exe_wait_rec[session]    <= exe_in_rec[session];
        exe_wait_reason[session] <= exe_in_reason[session];
        exe_wait_launch[session] <= exe_in_launch[session];
      end
    end
  end

  // Drive the slot from the waiting record or straight from the framer
  assign ord_issue = ord_wait_valid[slot_session] || ord_in_valid[slot_session];
  assign exe_issue = exe_wait_valid[slot_session] || exe_in_valid[slot_session];

  // Place a gate cancel in an order lane that no client record uses
  assign cancel_issue = !rst && !ord_issue && gate_cancel.offer_valid[slot_session] && !readback_first;

  for (genvar session = 0; session < NUM_SESSIONS; session++) begin : g_take
    assign gate_cancel.take[session] = cancel_issue && slot_session == SLOT_W'(session);
  end

  always_comb begin
    cancel_rec = '0;
    cancel_rec.msg_type = TYPE_CANCEL;
    cancel_rec.session = SESSION_FIELD_W'(slot_session);
    cancel_rec.handle = gate_cancel.offer_handle[slot_session];
    cancel_rec.generation = gate_cancel.offer_generation[slot_session];
    cancel_rec.account = gate_cancel.offer_account[slot_session];
    cancel_rec.flags[FLAG_GATE_CANCEL] = 1'b1;
  end

  assign slot.session = SESSION_W'(slot_session);
  assign slot.ord_valid = ord_issue || cancel_issue;
  assign slot.exe_valid = exe_issue;
  assign slot.slot_valid = ord_issue || cancel_issue || exe_issue || slot.rb_valid;

  always_comb begin
    if (ord_wait_valid[slot_session]) begin
      client_rec      = order_rec_t'(ord_wait_rec[slot_session]);
      slot.ord_reason = ord_wait_reason[slot_session];
      slot.ord_launch = ord_wait_launch[slot_session];
      slot.ord_epoch  = ord_wait_epoch[slot_session];
    end else begin
      client_rec      = order_rec_t'(ord_in_rec[slot_session]);
      slot.ord_reason = ord_in_reason[slot_session];
      slot.ord_launch = ord_in_launch[slot_session];
      slot.ord_epoch  = ord_in_epoch[slot_session];
    end

    // Clear client flags, because flag bit 0 marks a gate cancel down the pipeline
    client_rec.flags = '0;
    slot.ord = client_rec;

    if (cancel_issue) begin
      slot.ord        = cancel_rec;
      slot.ord_reason = REASON_NONE;
      slot.ord_launch = '0;
      slot.ord_epoch  = '0;
    end

    if (exe_wait_valid[slot_session]) begin
      slot.exe        = exec_rec_t'(exe_wait_rec[slot_session]);
      slot.exe_reason = exe_wait_reason[slot_session];
      slot.exe_launch = exe_wait_launch[slot_session];
    end else begin
      slot.exe        = exec_rec_t'(exe_in_rec[slot_session]);
      slot.exe_reason = exe_in_reason[slot_session];
      slot.exe_launch = exe_in_launch[slot_session];
    end
  end

  // Count the cycles that each register command has waited
  localparam int unsigned HOLD_WAIT = 32;
  localparam int unsigned WAIT_W = $clog2(HOLD_WAIT);
  localparam logic [WAIT_W-1:0] WAIT_FULL = WAIT_W'(HOLD_WAIT - 1);

  logic [WAIT_W-1:0] readback_waited;
  logic [WAIT_W-1:0] command_waited;
  logic readback_waiting;
  logic readback_hold_next;
  logic command_hold_next;
  logic readback_hold;
  logic readback_hold_positions;
  logic last_beat_hold;

  assign readback_waiting = readback.req_valid && !readback.req_ready;

  always_ff @(posedge clk) begin
    if (rst || !readback_waiting) begin
      readback_waited <= '0;
    end else if (readback_waited != WAIT_FULL) begin
      readback_waited <= readback_waited + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || !slot.command_waiting) begin
      command_waited <= '0;
    end else if (command_waited != WAIT_FULL) begin
      command_waited <= command_waited + 1'b1;
    end
  end

  // Hold last beats from the 33rd cycle of a wait until the command takes its slot or port
  assign readback_hold_next = readback_waiting && readback_waited == WAIT_FULL;
  assign command_hold_next = slot.command_waiting && command_waited == WAIT_FULL;

  always_ff @(posedge clk) begin
    if (rst) begin
      readback_hold  <= 1'b0;
      last_beat_hold <= 1'b0;
    end else begin
      readback_hold  <= readback_hold_next;
      last_beat_hold <= readback_hold_next || command_hold_next;
    end
  end

  always_ff @(posedge clk) begin
    if (readback_hold_next) begin
      readback_hold_positions <= readback.req_table == readback.TABLE_POSITION_LEDGER;
    end
  end

  // Send the hold to every framer straight from its register
  for (genvar session = 0; session < NUM_SESSIONS; session++) begin : g_hold
    assign ord_rec[session].last_beat_hold = last_beat_hold;
    assign exe_rec[session].last_beat_hold = last_beat_hold;
  end

  // Preview the next slot from the waiting records and the framers
  logic [SLOT_W-1:0] next_session;
  logic ord_next_held;
  logic exe_next_held;
  logic ord_next_ahead;
  logic exe_next_ahead;

  assign next_session = (slot_session == LAST_SESSION) ? '0 : slot_session + 1'b1;

  // A record completed outside its slot is certain to be issued in it. A framer that waits for
  // a last beat may complete a record in time for the next slot, so that record is shown too.
  assign ord_next_held = ord_wait_valid[next_session]
      || ord_in_valid[next_session] && next_session != slot_session;
  assign exe_next_held = exe_wait_valid[next_session]
      || exe_in_valid[next_session] && next_session != slot_session;

  // A framer under the hold cannot take its last beat in this cycle, so its record is left out
  assign ord_next_ahead = ord_in_ahead[next_session] && !last_beat_hold;
  assign exe_next_ahead = exe_in_ahead[next_session] && !last_beat_hold;

  always_comb begin
    // Only the keys of the records are previewed
    /* verilator lint_off UNUSEDSIGNAL */
    order_rec_t ord_next;
    exec_rec_t exe_next;
    /* verilator lint_on UNUSEDSIGNAL */

    if (ord_wait_valid[next_session]) begin
      ord_next = order_rec_t'(ord_wait_rec[next_session]);
      slot.ahead_ord_valid = ord_wait_reason[next_session] == REASON_NONE;
    end else begin
      ord_next = order_rec_t'(ord_in_rec[next_session]);
      slot.ahead_ord_valid = ord_next_held ? ord_in_reason[next_session] == REASON_NONE
          : ord_next_ahead;
    end

    if (exe_wait_valid[next_session]) begin
      exe_next = exec_rec_t'(exe_wait_rec[next_session]);
      slot.ahead_exe_valid = exe_wait_reason[next_session] == REASON_NONE;
    end else begin
      exe_next = exec_rec_t'(exe_in_rec[next_session]);
      slot.ahead_exe_valid = exe_next_held ? exe_in_reason[next_session] == REASON_NONE
          : exe_next_ahead;
    end

    slot.ahead_session = SESSION_W'(next_session);
    slot.ahead_ord_coid = ord_next.coid;
    slot.ahead_ord_account = ord_next.account;
    slot.ahead_ord_instrument = ord_next.instrument;
    slot.ahead_exe_account = exe_next.account;
    slot.ahead_exe_instrument = exe_next.instrument;

    // A readback can take a slot for which no order is shown
    slot.ahead_rb_valid = !ord_next_held && !ord_next_ahead;
    slot.ahead_rb_table = readback.req_table;
    slot.ahead_rb_account = readback.req_index[ACCOUNT_FIELD_W-1:0];
    slot.ahead_rb_key = readback.req_key;
  end

  // Place readback requests in slots with no order. A positions readback reads its pair on the
  // port that the preview gives to an order, so it takes only a slot that the preview showed
  // free, and never one whose order the framer did not complete in time.
  logic readback_previewed;

  always_ff @(posedge clk) begin
    if (rst) readback_previewed <= 1'b0;
    else readback_previewed <= slot.ahead_rb_valid;
  end

  // Give a held readback the slot ahead of a gate cancel, so that a sweep cannot keep it waiting
  assign readback_first = readback_hold && (!readback_hold_positions || readback_previewed);

  assign readback.req_ready = readback.req_valid && !ord_issue && !cancel_issue && !rst
      && (readback.req_table != readback.TABLE_POSITION_LEDGER || readback_previewed);
  assign slot.rb_valid = readback.req_ready;
  assign slot.rb_table = readback.req_table;
  assign slot.rb_index = readback.req_index;
  assign slot.rb_key = readback.req_key;

endmodule
