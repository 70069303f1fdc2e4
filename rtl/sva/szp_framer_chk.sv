// Framer checks

module szp_framer_chk
  import szp_pkg::*;
#(
    parameter int unsigned KIND = FRAMER_ORDER,
    parameter int unsigned NUM_INSTRUMENTS = 1
) (
    input logic               clk,
    input logic               rst,
    input logic               hold,
    // Reference records are never held for a command
    /* verilator lint_off UNUSEDSIGNAL */
    input logic               last_beat_hold,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               s_tvalid,
    input logic               s_tready,
    input logic               s_tlast,
    input logic               complete,
    input logic               out_valid,
    input logic [STAMP_W-1:0] out_launch,
    input logic [  SEQ_W-1:0] expected_seq,
    // Only the reference kind counts updates
    /* verilator lint_off UNUSEDSIGNAL */
    input reason_e            out_reason,
    input logic [       31:0] out_index,
    input logic               end_block,
    input logic               short_block,
    input logic               out_update,
    input logic               update_written
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic        [STAMP_W-1:0] cycle;
  logic        [STAMP_W-1:0] completion_cycle;
  int unsigned               since_tlast;
  int unsigned               since_complete;

  // Shadow the cycle count and spacing
  always_ff @(posedge clk) begin
    if (rst) begin
      cycle          <= '0;
      since_tlast    <= RECORD_SPACING;
      since_complete <= RECORD_SPACING;
    end else begin
      cycle <= cycle + 1'b1;
      if (s_tvalid && s_tready && s_tlast) begin
        since_tlast <= 1;
      end else if (since_tlast < RECORD_SPACING) begin
        since_tlast <= since_tlast + 1;
      end
      if (complete) begin
        since_complete <= 1;
      end else if (since_complete < RECORD_SPACING) begin
        since_complete <= since_complete + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (complete) begin
      completion_cycle <= cycle;
    end
  end

  // Check tready rules
  assert property (@(posedge clk) rst || hold |-> !s_tready)
  else $error("szp_framer_chk: tready high in reset or hold");

  assert property (@(posedge clk) disable iff (rst)
      s_tvalid && s_tready && s_tlast |-> since_tlast >= RECORD_SPACING)
  else $error("szp_framer_chk: tlast accepted %0d cycles after the previous one", since_tlast);

  // Check that no record completes under the last-beat hold
  if (KIND != FRAMER_REFERENCE) begin : g_last_beat_hold
    assert property (@(posedge clk) disable iff (rst) last_beat_hold |-> !complete)
    else $error("szp_framer_chk: record completed under the last-beat hold");
  end

  // Check record spacing and stamps
  assert property (@(posedge clk) disable iff (rst) complete |-> since_complete >= RECORD_SPACING)
  else $error("szp_framer_chk: records completed %0d cycles apart", since_complete);

  assert property (@(posedge clk) disable iff (rst)
      out_valid |-> out_launch == completion_cycle + STAMP_W'(DECISION_LATENCY))
  else
    $error(
        "szp_framer_chk: launch stamp %0d is not completion + %0d", out_launch, DECISION_LATENCY
    );

  assert property (@(posedge clk) disable iff (rst) out_valid |=> !out_valid)
  else $error("szp_framer_chk: record valid for two cycles");

  // Check the sequence number steps by one
  if (KIND != FRAMER_REFERENCE) begin : g_sequence
    assert property (@(posedge clk) disable iff (rst) $past(
        !rst
    ) && !$stable(
        expected_seq
    ) |-> expected_seq == $past(
        expected_seq
    ) + 1'b1)
    else $error("szp_framer_chk: expected sequence jumped");
  end else begin : g_no_sequence
    assert property (@(posedge clk) disable iff (rst) $past(!rst) |-> $stable(expected_seq))
    else $error("szp_framer_chk: reference stream changed its sequence number");
  end

  // Check the reference hold against a count kept from the framed records
  if (KIND == FRAMER_REFERENCE) begin : g_updates
    logic update;
    logic [2:0] queued;
    logic [2:0] waiting;

    assign update = out_valid && out_reason == REASON_NONE && out_index < 32'(NUM_INSTRUMENTS);
    assign waiting = queued + 3'(update);

    always_ff @(posedge clk) begin
      if (rst) queued <= '0;
      else queued <= waiting - 3'(update_written);
    end

    assert property (@(posedge clk) disable iff (rst) out_update == update)
    else $error("szp_framer_chk: update flag %b, record says %b", out_update, update);

    assert property (@(posedge clk) disable iff (rst) update_written |-> queued != '0)
    else $error("szp_framer_chk: table write with no update queued");

    assert property (@(posedge clk) disable iff (rst) waiting <= 3'd2)
    else $error("szp_framer_chk: %0d reference updates wait", waiting);

    assert property (@(posedge clk) disable iff (rst)
        s_tready == (!hold && !end_block && !short_block && waiting < 3'd2))
    else $error("szp_framer_chk: s_ref tready %b with %0d updates waiting", s_tready, waiting);
  end

endmodule

bind szp_framer szp_framer_chk #(
    .KIND(KIND),
    .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
) u_framer_chk (
    .clk         (clk),
    .rst         (rst),
    .hold        (hold),
    .last_beat_hold(out.last_beat_hold),
    .s_tvalid    (s_tvalid),
    .s_tready    (s_tready),
    .s_tlast     (s_tlast),
    .complete    (complete),
    .out_valid   (out.valid),
    .out_launch  (out.launch),
    .expected_seq(expected_seq),
    .out_reason  (out.reason),
    .out_index   (out.rec[63:32]),
    .end_block   (end_block),
    .short_block (short_block),
    .out_update  (update),
    .update_written(update_written)
);
