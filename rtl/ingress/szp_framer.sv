// Stream framer

module szp_framer
  import szp_pkg::*;
#(
    parameter int unsigned KIND = FRAMER_ORDER,
    parameter int unsigned SESSION = 0,
    parameter int unsigned NUM_INSTRUMENTS = 1
) (
    input  logic                           clk,
    input  logic                           rst,
    input  logic                           hold,
    input  logic                           s_tvalid,
    output logic                           s_tready,
    input  logic             [ BEAT_W-1:0] s_tdata,
    input  logic             [ KEEP_W-1:0] s_tkeep,
    input  logic                           s_tlast,
    input  logic             [EPOCH_W-1:0] epoch,
           szp_rec_if.framer               out,
    output logic             [  SEQ_W-1:0] expected_seq,
    // Table writes are counted by the reference kind only
    input  logic                           update_written
);

  localparam int unsigned BEATS = (KIND == FRAMER_REFERENCE) ? REF_BEATS : RECORD_BEATS;
  localparam int unsigned BEAT_INDEX_W = $clog2(RECORD_BEATS);
  localparam logic [BEAT_INDEX_W-1:0] LAST_BEAT = BEAT_INDEX_W'(BEATS - 1);
  localparam int unsigned AGE_W = $clog2(RECORD_SPACING + 1);
  localparam logic [AGE_W-1:0] SPACING = AGE_W'(RECORD_SPACING);
  localparam bit SEQUENCED = (KIND != FRAMER_REFERENCE);
  localparam logic [7:0] SESSION_VALUE = 8'(SESSION);
  localparam int unsigned HOLD_LEVEL = 2;

  if (KIND > FRAMER_REFERENCE) begin : g_bad_kind
    $error("szp_framer: unknown KIND %0d", KIND);
  end

  logic    [     STAMP_W-1:0]             cycle;
  logic    [BEAT_INDEX_W-1:0]             beat;
  logic                                   discard;
  logic    [       AGE_W-1:0]             tlast_age;
  logic    [       AGE_W-1:0]             first_age;
  logic                                   short_wait;
  logic    [       BEATS-1:0][BEAT_W-1:0] beats_q;

  logic                                   end_block;
  logic                                   short_block;
  logic                                   update;
  logic                                   update_block;
  logic                                   accept;
  logic                                   take;
  logic                                   at_last_beat;
  logic                                   complete;
  logic                                   short_record;
  logic                                   long_record;

  // Field checks, held until completion
  logic                                   keep_bad;
  logic                                   type_bad;
  logic                                   session_bad;
  logic                                   sequence_match;
  logic                                   field_bad;
  logic                                   field_checked;
  logic                                   quantity_zero;
  logic                                   keep_bad_now;
  reason_e                                reason_now;

  // Count cycles for the launch stamp
  always_ff @(posedge clk) begin
    if (rst) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 1'b1;
    end
  end

  // Gate tready, holding a beat that would end a record for spacing or for a waiting command
  assign end_block = (s_tlast || (at_last_beat && !discard))
      && (tlast_age < SPACING || SEQUENCED && out.last_beat_hold && !discard);
  assign short_block = short_wait && (first_age < SPACING);
  assign s_tready = !rst && !hold && !end_block && !short_block && !update_block;
  assign accept = s_tvalid && s_tready;
  assign take = accept && !discard;

  // Find the end of a record
  assign at_last_beat = (beat == LAST_BEAT);
  assign complete = take && (s_tlast || at_last_beat);
  assign short_record = s_tlast && !at_last_beat;
  assign long_record = at_last_beat && !s_tlast;

  // Track beat position and discard state
  always_ff @(posedge clk) begin
    if (rst) begin
      beat    <= '0;
      discard <= 1'b0;
    end else if (accept) begin
      if (discard) begin
        discard <= !s_tlast;
      end else if (complete) begin
        beat    <= '0;
        discard <= long_record;
      end else begin
        beat <= beat + 1'b1;
      end
    end
  end

  // Flag a record that waits for its last beat
  always_ff @(posedge clk) begin
    if (rst) begin
      out.ahead <= 1'b0;
    end else if (accept) begin
      out.ahead <= !discard && !complete && beat == LAST_BEAT - 1'b1;
    end
  end

  // Track spacing since the last tlast and the first beat
  always_ff @(posedge clk) begin
    if (rst) begin
      tlast_age  <= SPACING;
      first_age  <= SPACING;
      short_wait <= 1'b0;
    end else begin
      if (accept && s_tlast) begin
        tlast_age <= AGE_W'(1);
      end else if (tlast_age < SPACING) begin
        tlast_age <= tlast_age + 1'b1;
      end

      if (take && beat == '0) begin
        first_age <= AGE_W'(1);
      end else if (first_age < SPACING) begin
        first_age <= first_age + 1'b1;
      end

      if (complete && short_record) begin
        short_wait <= 1'b1;
      end else if (first_age + 1'b1 >= SPACING) begin
        short_wait <= 1'b0;
      end
    end
  end

  // Assemble beats, clearing the rest at a record start
  for (genvar index = 0; index < BEATS; index++) begin : g_beat
    always_ff @(posedge clk) begin
      if (take) begin
        if (beat == BEAT_INDEX_W'(index)) begin
          beats_q[index] <= s_tdata;
        end else if (beat == '0) begin
          beats_q[index] <= '0;
        end
      end
    end
  end

  // Check beat 0 fields
  always_ff @(posedge clk) begin
    if (take && beat == '0) begin
      if (KIND == FRAMER_ORDER) begin
        type_bad <= !(s_tdata[7:0] inside {TYPE_NEW, TYPE_CANCEL, TYPE_REPLACE});
      end else if (KIND == FRAMER_EXECUTION) begin
        type_bad <= !(s_tdata[7:0] inside {[EXEC_ACK : EXEC_REPLACE_REJECTED]});
      end else begin
        type_bad <= s_tdata[7:0] != TYPE_REFERENCE;
      end
      session_bad <= SEQUENCED && (s_tdata[15:8] != SESSION_VALUE);
      sequence_match <= s_tdata[63:32] == expected_seq;
      field_checked <= (KIND == FRAMER_ORDER) && (s_tdata[7:0] inside {TYPE_NEW, TYPE_REPLACE});
      field_bad <= !(s_tdata[23:16] inside {SIDE_BUY, SIDE_SELL}) || (s_tdata[31:24] > TIF_GTC);
    end
  end

  // Check quantity on beat 3
  always_ff @(posedge clk) begin
    if (take && beat == BEAT_INDEX_W'(3)) begin
      quantity_zero <= s_tdata[QTY_W-1:0] == '0;
    end
  end

  // Collect tkeep over the record
  assign keep_bad_now = s_tkeep != '1;

  always_ff @(posedge clk) begin
    if (rst) begin
      keep_bad <= 1'b0;
    end else if (take) begin
      keep_bad <= complete ? 1'b0 : (keep_bad && beat != '0) || keep_bad_now;
    end
  end

  // Pick the framing reason
  always_comb begin
    if (short_record || long_record) begin
      reason_now = REASON_MALFORMED_LENGTH;
    end else if (keep_bad || keep_bad_now) begin
      reason_now = REASON_MALFORMED_KEEP;
    end else if (type_bad) begin
      reason_now = REASON_UNKNOWN_TYPE;
    end else if (session_bad) begin
      reason_now = REASON_WRONG_SESSION;
    end else if (SEQUENCED && !sequence_match) begin
      reason_now = REASON_SEQUENCE;
    end else if (field_checked && (field_bad || quantity_zero)) begin
      reason_now = REASON_BAD_FIELD;
    end else begin
      reason_now = REASON_NONE;
    end
  end

  // Advance the expected sequence number
  always_ff @(posedge clk) begin
    if (rst) begin
      expected_seq <= SEQ_W'(1);
    end else if (SEQUENCED && complete &&
                 (reason_now == REASON_NONE || reason_now == REASON_BAD_FIELD)) begin
      expected_seq <= expected_seq + 1'b1;
    end
  end

  // Register the framed record
  always_ff @(posedge clk) begin
    if (rst) begin
      out.valid <= 1'b0;
    end else begin
      out.valid <= complete;
    end
  end

  always_ff @(posedge clk) begin
    if (complete) begin
      out.reason <= reason_now;
      out.launch <= cycle + STAMP_W'(DECISION_LATENCY);
      out.epoch  <= epoch;
    end
  end

  assign out.rec = beats_q;

  // Count waiting reference updates
  if (KIND == FRAMER_REFERENCE) begin : g_updates
    logic index_bad;
    logic [1:0] queued;
    logic [1:0] waiting;

    // Check the instrument index on beat 0
    always_ff @(posedge clk) begin
      if (take && beat == '0) begin
        index_bad <= s_tdata[63:32] >= 32'(NUM_INSTRUMENTS);
      end
    end

    // Flag an update alongside the framed record
    always_ff @(posedge clk) begin
      if (rst) begin
        update <= 1'b0;
      end else begin
        update <= complete && reason_now == REASON_NONE && !index_bad;
      end
    end

    // An update waits from the cycle it is presented until the static unit writes it into the
    // table, so the presented update is added to the queued ones.
    assign waiting = queued + 2'(update);
    assign update_block = waiting >= 2'(HOLD_LEVEL);

    always_ff @(posedge clk) begin
      if (rst) begin
        queued <= '0;
      end else begin
        queued <= waiting - 2'(update_written);
      end
    end
  end else begin : g_no_updates
    assign update = 1'b0;
    assign update_block = 1'b0;
  end

endmodule
