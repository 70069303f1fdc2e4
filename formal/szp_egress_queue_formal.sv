// Egress queue formal harness

module szp_egress_queue_formal
  import szp_pkg::*;
#(
    parameter int unsigned DEPTH = 6,
    parameter int unsigned ID_W = 3,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst,
    input logic push,
    input logic [ID_W-1:0] push_id,
    input logic [STAMP_W-1:0] push_lead,
    input logic insert,
    input logic [ID_W-1:0] insert_id,
    input logic m_tready
);
  localparam int unsigned BEAT_INDEX_W = $clog2(RECORD_BEATS);
  // Hand-off comes 12 to 15 cycles after completion and the launch 20 cycles after it
  localparam int unsigned MIN_LEAD = DECISION_LATENCY - STAGE_HANDOFF - 4;
  localparam int unsigned MAX_LEAD = DECISION_LATENCY - STAGE_HANDOFF - 1;
  localparam int unsigned WINDOW_LAST = RECORD_BEATS + 1;
  localparam int unsigned MODEL_W = $clog2(DEPTH + 2);

  logic [STAMP_W-1:0] cycle;
  logic [STAMP_W-1:0] push_launch;
  order_rec_t push_rec;
  order_rec_t insert_rec;
  logic m_tvalid;
  logic [BEAT_W-1:0] m_tdata;
  logic [KEEP_W-1:0] m_tkeep;
  logic m_tlast;
  logic [COUNT_W-1:0] count;
  logic busy;
  logic started;
  logic pop;

  // Each beat carries its record's identity, whether it is a gate cancel and its number
  function automatic order_rec_t make_record(input logic [ID_W-1:0] id, input logic cancel);
    logic [RECORD_BEATS-1:0][BEAT_W-1:0] beats;
    for (int b = 0; b < RECORD_BEATS; b++) begin
      beats[b] = BEAT_W'({cancel, id, BEAT_INDEX_W'(b)});
    end
    return order_rec_t'(beats);
  endfunction

  assign push_launch = cycle + push_lead;
  assign push_rec = make_record(push_id, 1'b0);
  assign insert_rec = make_record(insert_id, 1'b1);

  szp_egress_queue #(
      .DEPTH(DEPTH)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .cycle      (cycle),
      .push       (push),
      .push_rec   (push_rec),
      .push_launch(push_launch),
      .insert     (insert),
      .insert_rec (insert_rec),
      .m_tvalid   (m_tvalid),
      .m_tready   (m_tready),
      .m_tdata    (m_tdata),
      .m_tkeep    (m_tkeep),
      .m_tlast    (m_tlast),
      .count      (count),
      .busy       (busy),
      .started    (started),
      .pop        (pop)
  );

  // Start in reset
  logic started_run = 1'b0;
  always_ff @(posedge clk) started_run <= 1'b1;

  always_ff @(posedge clk) begin
    if (rst) cycle <= '0;
    else cycle <= cycle + 1'b1;
  end

  // Reference queue: records in the order they must leave, head first
  logic [DEPTH:0] model_cancel;
  logic [DEPTH:0][ID_W-1:0] model_id;
  logic [DEPTH:0][STAMP_W-1:0] model_launch;
  logic [MODEL_W-1:0] model_count;
  logic head_sending;
  logic [BEAT_INDEX_W-1:0] head_beat;
  logic stalled;
  logic [3:0] window;
  logic [STAMP_W-1:0] last_launch;
  logic launch_seen;
  logic pop_done_q;

  // Pushes keep launch order, one record time apart, within the hand-off lead
  always_comb begin
    assume (rst == !started_run);
    if (rst) begin
      assume (!push && !insert);
    end else begin
      if (push) begin
        assume (push_lead >= STAMP_W'(MIN_LEAD) && push_lead <= STAMP_W'(MAX_LEAD));
        if (launch_seen) assume (STAMP_W'(push_launch - last_launch) >= STAMP_W'(RECORD_BEATS)
                                 && STAMP_W'(push_launch - last_launch) < STAMP_W'(2 * MAX_LEAD));
        assume (push_lead > STAMP_W'(window));
        assume (32'(model_count) < DEPTH);
      end

      // A gate cancel comes only in a window that no launch needs
      if (insert) begin
        assume (!busy);
        assume (window == '0);
        assume (32'(model_count) + 32'(push) < DEPTH);
        for (int i = 0; i <= int'(DEPTH); i++) begin
          if (i < int'(model_count) && !(i == 0 && head_sending) && !model_cancel[i]) begin
            assume (STAMP_W'(model_launch[i] - cycle) > STAMP_W'(WINDOW_LAST));
            assume (STAMP_W'(model_launch[i] - cycle) <= STAMP_W'(MAX_LEAD));
          end
        end
        if (push) assume (push_lead > STAMP_W'(WINDOW_LAST));
      end
    end
  end

  // Follow the stream
  logic beat_taken;
  logic head_done;
  logic at_head;
  assign beat_taken = m_tvalid && m_tready;
  assign head_done = beat_taken && m_tlast;
  assign at_head = head_sending && model_count != '0;

  always_ff @(posedge clk) begin
    logic [DEPTH:0] cancel_next;
    logic [DEPTH:0][ID_W-1:0] id_next;
    logic [DEPTH:0][STAMP_W-1:0] launch_next;
    int unsigned count_next;
    int unsigned place;

    if (rst) begin
      model_count <= '0;
      head_sending <= 1'b0;
      head_beat <= '0;
      stalled <= 1'b0;
      window <= '0;
      launch_seen <= 1'b0;
      last_launch <= '0;
    end else begin
      cancel_next = model_cancel;
      id_next = model_id;
      launch_next = model_launch;
      count_next = 32'(model_count);

      // The head leaves with its last beat
      if (head_done) begin
        for (int i = 0; i < int'(DEPTH); i++) begin
          cancel_next[i] = cancel_next[i+1];
          id_next[i] = id_next[i+1];
          launch_next[i] = launch_next[i+1];
        end
        count_next = count_next - 1;
      end

      // A gate cancel goes ahead of every record not yet started
      if (insert) begin
        place = (head_sending && !head_done) ? 1 : 0;
        for (int i = int'(DEPTH); i > 0; i--) begin
          if (i > int'(place)) begin
            cancel_next[i] = cancel_next[i-1];
            id_next[i] = id_next[i-1];
            launch_next[i] = launch_next[i-1];
          end
        end
        cancel_next[place] = 1'b1;
        id_next[place] = insert_id;
        launch_next[place] = '0;
        count_next = count_next + 1;
      end

      // A record joins at the tail
      if (push) begin
        cancel_next[count_next] = 1'b0;
        id_next[count_next] = push_id;
        launch_next[count_next] = push_launch;
        count_next = count_next + 1;
        last_launch <= push_launch;
        launch_seen <= 1'b1;
      end

      model_cancel <= cancel_next;
      model_id <= id_next;
      model_launch <= launch_next;
      model_count <= MODEL_W'(count_next);

      if (started) head_sending <= 1'b1;
      else if (head_done) head_sending <= 1'b0;
      if (head_done) head_beat <= '0;
      else if (beat_taken) head_beat <= head_beat + 1'b1;

      // A stall excuses lateness until the queue is empty again
      if (m_tvalid && !m_tready) stalled <= 1'b1;
      else if (count_next == 0) stalled <= 1'b0;

      if (insert) window <= 4'(WINDOW_LAST);
      else if (window != '0) window <= window - 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (started_run && !rst) begin
      // Every beat belongs to the head, in order, and the sixth is the last
      if (m_tvalid) begin
        assert (at_head);
        assert (m_tdata == BEAT_W'({model_cancel[0], model_id[0], head_beat}));
        assert (m_tlast == (32'(head_beat) == RECORD_BEATS - 1));
      end

      // A record starts only at the head, once
      if (started) begin
        assert (model_count != '0);
        assert (!head_sending || head_done);
      end
      if (head_sending) assert (m_tvalid);

      // A record is neither early nor, without a stall, late
      if (model_count != '0 && !head_sending && !model_cancel[0]) begin
        if (started) assert (stalled || model_launch[0] == cycle + 1'b1);
        if (!stalled && model_launch[0] == cycle + 1'b1) assert (started);
        assert (stalled || STAMP_W'(model_launch[0] - cycle) <= STAMP_W'(MAX_LEAD));
      end

      // The queue holds every record not yet sent, and no other
      assert (32'(model_count) <= DEPTH);
      assert (count == COUNT_W'(model_count) - COUNT_W'(pop_done_q));
    end
  end

  // Invariants that tie the reference queue to the slots and pointers
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  logic [DEPTH-1:0][INDEX_W-1:0] position;
  logic [STAMP_W-1:0] lead;

  always_comb begin
    position[0] = dut.read_index;
    for (int k = 1; k < int'(DEPTH); k++) begin
      position[k] = (position[k-1] == INDEX_W'(DEPTH - 1)) ? '0 : position[k-1] + 1'b1;
    end
  end

  always_comb begin
    lead = '0;
    if (started_run && !rst) begin
      // Head in flight and the output register
      assert (head_sending == (dut.sending || pop_done_q));
      if (pop_done_q) begin
        assert (dut.tvalid_q && m_tlast && 32'(head_beat) == RECORD_BEATS - 1);
      end
      if (dut.sending) begin
        assert (dut.tvalid_q && dut.beat == head_beat && dut.due_count != '0);
        assert (32'(head_beat) < RECORD_BEATS - 1);
      end
      if (!head_sending) assert (!dut.tvalid_q && head_beat == '0);
      assert (32'(head_beat) < RECORD_BEATS);
      assert (window <= 4'(WINDOW_LAST));

      // Pointers
      assert (32'(dut.read_index) < DEPTH && 32'(dut.write_index) < DEPTH);
      assert (32'(dut.due_index) < DEPTH);
      assert (dut.due_count <= count);
      assert (32'(dut.write_index) == (32'(dut.read_index) + 32'(count)) % DEPTH);
      assert (32'(dut.due_index) == (32'(dut.read_index) + 32'(dut.due_count)) % DEPTH);

      // Every record not yet freed sits in its slot in queue order
      for (int k = 0; k < int'(DEPTH); k++) begin
        if (k < int'(count)) begin
          assert (dut.slot_rec[position[k]] == make_record(model_id[k+int'(pop_done_q)],
                                                          model_cancel[k+int'(pop_done_q)]));
          if (!model_cancel[k+int'(pop_done_q)]) begin
            assert (dut.slot_launch[position[k]] == model_launch[k+int'(pop_done_q)]);
          end

          // A record not yet due is ahead of its launch, within the lead
          if (k >= int'(dut.due_count)) begin
            lead = STAMP_W'(model_launch[k+int'(pop_done_q)] - cycle);
            assert (!model_cancel[k+int'(pop_done_q)]);
            assert (lead >= STAMP_W'(1) && lead <= STAMP_W'(MAX_LEAD));
            assert (lead >= STAMP_W'(window));
            if (k > int'(dut.due_count)) begin
              assert (STAMP_W'(model_launch[k+int'(pop_done_q)]
                               - model_launch[k-1+int'(pop_done_q)]) >= STAMP_W'(RECORD_BEATS));
            end
          end

          // Without a stall only gate cancels wait once due
          if (!stalled && k < int'(dut.due_count) && !(k == 0 && dut.sending)) begin
            assert (model_cancel[k+int'(pop_done_q)]);
            assert (k == 0 && window == 4'(WINDOW_LAST));
          end
        end
      end
      // A gate cancel leaves at full rate inside its window
      if (!stalled && head_sending && model_cancel[0]) begin
        assert (32'(window) == RECORD_BEATS - 32'(head_beat));
      end
      if (model_count != '0 && !model_cancel[model_count-1]) begin
        assert (launch_seen && model_launch[model_count-1] == last_launch);
      end
    end
  end

  // The queue frees its entry when it loads the last beat
  always_ff @(posedge clk) begin
    if (rst || head_done) pop_done_q <= 1'b0;
    else if (pop) pop_done_q <= 1'b1;
  end

endmodule
