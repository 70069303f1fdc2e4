// Decision and hand-off

module szp_decision
  import szp_pkg::*;
(
    input logic                       clk,
    input logic                       rst,
          szp_slot_if.unit            slot,
          szp_lookup_if.user          lookup,
          szp_verdict_if.decision     static_verdict,
          szp_verdict_if.decision     order_verdict,
          szp_verdict_if.decision     exposure_verdict,
          szp_verdict_if.decision     rate_verdict,
          szp_verdict_if.decision     kill_verdict,
          szp_order_ctx_if.user       order_ctx,
          szp_ledger_if.decision      ledger,
          szp_handoff_if.decision     handoff,
          szp_gate_cancel_if.decision gate_cancel
);

  localparam int unsigned CARRY_DEPTH = 16;
  localparam int unsigned CARRY_ADDR_W = $clog2(CARRY_DEPTH);
  localparam int unsigned CARRY_W = STAMP_W + RECORD_W;
  localparam int unsigned COMBINATIONS = 4;
  localparam int unsigned SOURCES = 6;

  localparam int unsigned REASON_CODES = int'(REASON_CAPACITY_POSITIONS) + 1;

  typedef logic [REASON_CODES-1:1] reason_set_t;

  // One bit per reject code
  function automatic reason_set_t reason_bit(input reason_e reason);
    reason_bit = '0;
    for (int code = 1; code < REASON_CODES; code++) begin
      reason_bit[code] = reason == reason_e'(code);
    end
  endfunction

  // Lowest code of a set
  function automatic reason_e lowest_reason(input reason_set_t set);
    lowest_reason = REASON_NONE;
    for (int code = REASON_CODES - 1; code >= 1; code--) begin
      if (set[code]) lowest_reason = reason_e'(code);
    end
  endfunction

  logic        [          CARRY_ADDR_W-1:0]                cycle;
  logic        [STAGE_HANDOFF:STAGE_SLOT+1]                slot_valid_q;
  logic        [STAGE_HANDOFF:STAGE_SLOT+1]                ord_valid_q;
  logic        [ STAGE_LEDGER:STAGE_SLOT+1]                exe_valid_q;
  logic        [STAGE_HANDOFF:STAGE_SLOT+1]                gate_q;
  logic        [STAGE_HANDOFF:STAGE_SLOT+1][SESSION_W-1:0] session_q;
  reason_e     [ STAGE_LEDGER:STAGE_SLOT+1]                framing_q;

  reason_set_t [          COMBINATIONS-1:0]                verdict_set;
  logic        [          COMBINATIONS-1:0]                verdict_refused;
  reason_set_t [          COMBINATIONS-1:0]                ledger_set;
  logic        [          COMBINATIONS-1:0]                ledger_refused;
  reason_e     [          COMBINATIONS-1:0]                lookup_reason;
  logic        [          COMBINATIONS-1:0]                lookup_refused;
  reason_e     [          COMBINATIONS-1:0]                ledger_lookup_reason;
  reason_e     [          COMBINATIONS-1:0]                ledger_reason;
  logic        [                       1:0]                accept_history;
  reason_e                                                 selected;
  logic                                                    ord_accept;

  logic                                                    handoff_accept;
  reason_e                                                 handoff_reason;
  logic                                                    handoff_keep_handle;
  logic        [              HANDLE_W-1:0]                handoff_handle;
  logic        [                 GEN_W-1:0]                handoff_generation;
  order_rec_t                                              handoff_matched;
  reason_e     [          COMBINATIONS-1:0][  SOURCES-1:0] client_reason;
  reason_set_t [          COMBINATIONS-1:0]                client_set;
  logic        [          COMBINATIONS-1:0]                client_refused;

  order_rec_t                                              carry_rec;
  logic        [               CARRY_W-1:0]                carry_write;
  logic        [               CARRY_W-1:0]                carry_read;
  order_rec_t                                              base;

  // Count cycles for the carry RAM address
  always_ff @(posedge clk) begin
    if (rst) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 1'b1;
    end
  end

  // Carry lane flags down the pipeline
  always_ff @(posedge clk) begin
    if (rst) begin
      slot_valid_q <= '0;
      ord_valid_q  <= '0;
      exe_valid_q  <= '0;
      gate_q       <= '0;
    end else begin
      slot_valid_q <= {slot_valid_q[STAGE_HANDOFF-1:STAGE_SLOT+1], slot.slot_valid};
      ord_valid_q <= {ord_valid_q[STAGE_HANDOFF-1:STAGE_SLOT+1], slot.ord_valid};
      exe_valid_q <= {exe_valid_q[STAGE_LEDGER-1:STAGE_SLOT+1], slot.exe_valid};
      gate_q <= {
        gate_q[STAGE_HANDOFF-1:STAGE_SLOT+1], slot.ord_valid && slot.ord.flags[FLAG_GATE_CANCEL]
      };
    end
  end

  always_ff @(posedge clk) begin
    session_q <= {session_q[STAGE_HANDOFF-1:STAGE_SLOT+1], slot.session};
    framing_q <= {framing_q[STAGE_LEDGER-1:STAGE_SLOT+1], slot.ord_reason};
  end

  // Carry the order record to the hand-off in a RAM
  always_comb begin
    carry_rec = slot.ord;
    carry_rec.epoch = slot.ord_epoch[EPOCH_FIELD_W-1:0];
  end

  assign carry_write = {slot.ord_launch, carry_rec};

  szp_ram_1r1w #(
      .DEPTH(CARRY_DEPTH),
      .WIDTH(CARRY_W)
  ) u_carry (
      .clk    (clk),
      .rst    (rst),
      .rd_en  (ord_valid_q[STAGE_LEDGER]),
      .rd_addr(cycle - CARRY_ADDR_W'(STAGE_LEDGER)),
      .rd_data(carry_read),
      .wr_en  (slot.ord_valid),
      .wr_addr(cycle),
      .wr_data(carry_write)
  );

  // Combine verdicts per accept combination at stage 9
  // Merge the reasons as code bits and find the lowest code at L, so the verdict ports see only
  // a decode and an OR before the register. The lookup verdict settles last in its stage, so it
  // is registered as a code and decoded at L, beside the other sources' lowest code.
  always_comb begin
    for (int combination = 0; combination < COMBINATIONS; combination++) begin
      client_reason[combination] = {
        framing_q[STAGE_VERDICT],
        static_verdict.reason[combination],
        order_verdict.reason[combination],
        exposure_verdict.reason[combination],
        rate_verdict.reason[combination],
        kill_verdict.reason[combination]
      };
      client_set[combination] = '0;
      client_refused[combination] = 1'b0;
      for (int source = 0; source < SOURCES; source++) begin
        client_set[combination] |= reason_bit(client_reason[combination][source]);
        client_refused[combination] |= client_reason[combination][source] != REASON_NONE;
      end

      // Judge a gate cancel by the order verdict alone
      if (gate_q[STAGE_VERDICT]) begin
        verdict_set[combination] = reason_bit(order_verdict.reason[combination]);
        verdict_refused[combination] = order_verdict.reason[combination] != REASON_NONE;
      end else begin
        verdict_set[combination] = client_set[combination];
        verdict_refused[combination] = client_refused[combination];
      end

      // Keep the lookup verdict apart
      lookup_reason[combination] = gate_q[STAGE_VERDICT] ? REASON_NONE
          : lookup.ord_reason[combination];
      lookup_refused[combination] = !gate_q[STAGE_VERDICT]
          && lookup.ord_reason[combination] != REASON_NONE;
    end
  end

  always_ff @(posedge clk) begin
    ledger_set           <= verdict_set;
    ledger_refused       <= verdict_refused | lookup_refused;
    ledger_lookup_reason <= lookup_reason;
  end

  // Take the lowest code of each combination
  for (genvar combination = 0; combination < COMBINATIONS; combination++) begin : g_lowest
    assign ledger_reason[combination] = lowest_reason(
        ledger_set[combination] | reason_bit(ledger_lookup_reason[combination])
    );
  end

  // Select by the accepts of the two slots ahead
  assign selected   = ledger_reason[accept_history];
  assign ord_accept = ord_valid_q[STAGE_LEDGER] && !ledger_refused[accept_history];

  always_ff @(posedge clk) begin
    if (rst) begin
      accept_history <= '0;
    end else begin
      accept_history <= {accept_history[0], ord_accept};
    end
  end

  // Broadcast at the ledger stage
  assign ledger.slot_valid = slot_valid_q[STAGE_LEDGER];
  assign ledger.session    = session_q[STAGE_LEDGER];
  assign ledger.ord_valid  = ord_valid_q[STAGE_LEDGER];
  assign ledger.ord_accept = ord_accept;
  assign ledger.ord_reason = ord_valid_q[STAGE_LEDGER] ? selected : REASON_NONE;
  assign ledger.exe_valid  = exe_valid_q[STAGE_LEDGER];

  // Register the outcome for the hand-off
  always_ff @(posedge clk) begin
    handoff_accept      <= ord_accept;
    handoff_reason      <= selected;
    handoff_keep_handle <= framing_q[STAGE_LEDGER] == REASON_NONE;
    handoff_handle      <= order_ctx.handle;
    handoff_generation  <= order_ctx.generation;
    handoff_matched     <= order_ctx.matched;
  end

  // Build the forwarded order or the reject
  assign base = order_rec_t'(carry_read[RECORD_W-1:0]);

  always_comb begin
    handoff.rec = base;
    if (handoff_accept) begin
      handoff.rec.handle     = handoff_handle;
      handoff.rec.generation = handoff_generation;
      handoff.rec.flags      = '0;
      handoff.rec.reason     = REASON_NONE;
    end else begin
      handoff.rec.reason = handoff_reason;
      if (base.msg_type inside {TYPE_NEW, TYPE_CANCEL, TYPE_REPLACE}) begin
        handoff.rec.msg_type = TYPE_REJECT | base.msg_type;
      end else begin
        handoff.rec.msg_type = TYPE_REJECT;
      end
      if (base.msg_type inside {TYPE_CANCEL, TYPE_REPLACE} && handoff_keep_handle) begin
        handoff.rec.handle     = handoff_handle;
        handoff.rec.generation = handoff_generation;
      end else begin
        handoff.rec.handle     = '0;
        handoff.rec.generation = '0;
      end
    end
  end

  assign handoff.valid = ord_valid_q[STAGE_HANDOFF] && !gate_q[STAGE_HANDOFF];
  assign handoff.session = session_q[STAGE_HANDOFF];
  assign handoff.accept = handoff_accept;
  assign handoff.launch = carry_read[CARRY_W-1-:STAMP_W];

  // Return refused gate cancels to the kill unit at L
  assign gate_cancel.drop_valid = ord_valid_q[STAGE_LEDGER] && gate_q[STAGE_LEDGER] && !ord_accept;
  assign gate_cancel.drop_session = session_q[STAGE_LEDGER];

  // Send accepted gate cancels to their egress, built from the order they matched
  always_comb begin
    gate_cancel.send_rec = handoff_matched;
    gate_cancel.send_rec.msg_type = TYPE_CANCEL;
    gate_cancel.send_rec.tif = '0;
    gate_cancel.send_rec.seq_num = '0;
    gate_cancel.send_rec.reason = '0;
    gate_cancel.send_rec.epoch = '0;
    gate_cancel.send_rec.reserved = '0;
    gate_cancel.send_rec.flags = '0;
    gate_cancel.send_rec.flags[FLAG_GATE_CANCEL] = 1'b1;
  end

  assign gate_cancel.send_valid = ord_valid_q[STAGE_HANDOFF] && gate_q[STAGE_HANDOFF]
      && handoff_accept;
  assign gate_cancel.send_session = session_q[STAGE_HANDOFF];

endmodule
