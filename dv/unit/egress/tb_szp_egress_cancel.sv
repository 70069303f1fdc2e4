// Gate-cancel pacing and placement testbench

module tb_szp_egress_cancel;
  import szp_pkg::*;

  localparam int SESSIONS = 4;
  localparam int SESSION = 2;
  localparam int CREDITS = 4;
  localparam int WATCHDOG_CYCLES = 1_000_000;

  typedef struct {
    int         completed;
    bit         accept;
    order_rec_t rec;
  } decision_t;

  logic clk;
  logic rst;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  szp_handoff_if handoff (.clk(clk));
  szp_gate_cancel_if #(.NUM_SESSIONS(SESSIONS)) gate_cancel (.clk(clk));

  logic              ord_framed;
  logic [      15:0] gap;
  logic              cancel_valid;
  order_rec_t        cancel_rec;
  logic              cancel_ready;
  logic              cancel_started;
  logic              window_free;
  logic              stall_hold;
  logic              m_ord_tvalid;
  logic              m_ord_tready;
  logic [BEAT_W-1:0] m_ord_tdata;
  logic [KEEP_W-1:0] m_ord_tkeep;
  logic              m_ord_tlast;
  logic              m_rsp_tvalid;
  logic              m_rsp_tready;
  logic [BEAT_W-1:0] m_rsp_tdata;
  logic [KEEP_W-1:0] m_rsp_tkeep;
  logic              m_rsp_tlast;

  szp_egress_cancel #(
      .SESSION(SESSION)
  ) u_pacer (
      .clk           (clk),
      .rst           (rst),
      .gate_cancel   (gate_cancel),
      .gap           (gap),
      .cancel_valid  (cancel_valid),
      .cancel_rec    (cancel_rec),
      .cancel_ready  (cancel_ready),
      .cancel_started(cancel_started)
  );

  szp_egress #(
      .SESSION(SESSION)
  ) u_egress (
      .clk           (clk),
      .rst           (rst),
      .handoff       (handoff),
      .ord_framed    (ord_framed),
      .cancel_valid  (cancel_valid),
      .cancel_rec    (cancel_rec),
      .cancel_ready  (cancel_ready),
      .window_free   (window_free),
      .cancel_started(cancel_started),
      .stall_hold    (stall_hold),
      .m_ord_tvalid  (m_ord_tvalid),
      .m_ord_tready  (m_ord_tready),
      .m_ord_tdata   (m_ord_tdata),
      .m_ord_tkeep   (m_ord_tkeep),
      .m_ord_tlast   (m_ord_tlast),
      .m_rsp_tvalid  (m_rsp_tvalid),
      .m_rsp_tready  (m_rsp_tready),
      .m_rsp_tdata   (m_rsp_tdata),
      .m_rsp_tkeep   (m_rsp_tkeep),
      .m_rsp_tlast   (m_rsp_tlast)
  );

  string      test_name;
  int         cycle;
  int         errors;
  int         percent_record;
  int         percent_stall;
  int         cancels_wanted;
  int         cancels_sent;
  int         cancels_seen;
  int         decisions_seen;
  int         late_decisions;
  int         last_cancel_start;
  int         shortest_gap;
  int         next_allowed;
  int         started_count;
  int         burst;
  int         last_launch;
  int         stall_count;
  int         last_cancel_stalls;
  int         exact_checks;
  int         exact_checks_fastest;

  decision_t  due          [int];
  decision_t  at_handoff   [int];
  order_rec_t cancel_queue [$];
  int         send_cycles  [$];
  int         pending_sends[int];

  // Beats of the record being received on m_ord
  logic [RECORD_W-1:0] received;
  int                  beat;
  int                  first_beat_cycle;
  int                  first_beat_stalls;
  bit                  presenting;

  function automatic int chance(int percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  function automatic order_rec_t random_record(bit gate);
    order_rec_t rec;
    for (int word = 0; word < RECORD_W / 32; word++) rec[32*word+:32] = $urandom();
    rec.flags = '0;
    rec.flags[FLAG_GATE_CANCEL] = gate;
    return rec;
  endfunction

  // Collect one m_ord beat and check a finished record
  task automatic receive_beat();
    if (m_ord_tvalid && beat == 0 && !presenting) begin
      first_beat_cycle = cycle;
      first_beat_stalls = stall_count - int'(!m_ord_tready);
      presenting = 1;
    end
    if (m_ord_tvalid && m_ord_tready) begin
      received[BEAT_W*beat+:BEAT_W] = m_ord_tdata;
      if (m_ord_tlast !== (beat == RECORD_BEATS - 1)) begin
        $display("ERROR cycle %0d: tlast %b on beat %0d", cycle, m_ord_tlast, beat);
        errors++;
      end
      beat++;
      if (beat == RECORD_BEATS) begin
        check_record(order_rec_t'(received), first_beat_cycle, first_beat_stalls);
        beat = 0;
        presenting = 0;
      end
    end
  endtask

  task automatic check_record(order_rec_t rec, int first, int stalls);
    if (rec.flags[FLAG_GATE_CANCEL]) begin
      automatic int sent = first;
      if (cancel_queue.size() == 0 || rec !== cancel_queue[0]) begin
        $display("ERROR cycle %0d: gate cancel %h out of order or unknown", cycle, rec);
        errors++;
      end else begin
        void'(cancel_queue.pop_front());
        sent = send_cycles.pop_front();
      end

      // A gate cancel that waited behind the previous one, with no decision due and no stall
      // since, must leave exactly one gap after it
      if (last_cancel_start >= 0 && sent < last_cancel_start && last_launch < last_cancel_start &&
          stalls == last_cancel_stalls) begin
        if (first - last_cancel_start != int'(gap)) begin
          $display("ERROR cycle %0d: waiting gate cancel started %0d cycles after the last, gap %0d",
                   cycle, first - last_cancel_start, gap);
          errors++;
        end
        exact_checks++;
        if (gap == 16'd6) exact_checks_fastest++;
      end

      if (last_cancel_start >= 0) begin
        if (first - last_cancel_start < int'(gap)) begin
          $display("ERROR cycle %0d: gate cancels %0d cycles apart, gap %0d", cycle,
                   first - last_cancel_start, gap);
          errors++;
        end
        if (first - last_cancel_start < shortest_gap) shortest_gap = first - last_cancel_start;
      end
      last_cancel_start = first;
      last_cancel_stalls = stalls;
      cancels_seen++;
    end else begin
      // Under backpressure a decision leaves late but still in order
      if (percent_stall != 0 && due.size() != 0) begin
        automatic int oldest;
        void'(due.first(oldest));
        if (first >= oldest) first = oldest;
      end
      if (!due.exists(first)) begin
        $display("ERROR cycle %0d: forwarded order started at %0d, which no decision is due at",
                 cycle, first);
        errors++;
        late_decisions++;
      end else begin
        if (rec !== due[first].rec) begin
          $display("ERROR cycle %0d: forwarded order differs", cycle);
          errors++;
        end
        due.delete(first);
      end
      decisions_seen++;
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "egress_pacing";
    percent_record = 60;
    percent_stall = 0;
    cancels_wanted = 2000;
    case (test_name)
      "egress_pacing": ;
      "egress_pacing_busy": percent_record = 100;
      "egress_pacing_stall": percent_stall = 20;
      default: begin
        $display("ERROR unknown test %s", test_name);
        $fatal(1);
      end
    endcase
    $display("Running %s", test_name);

    errors = 0;
    cancels_sent = 0;
    cancels_seen = 0;
    decisions_seen = 0;
    late_decisions = 0;
    started_count = 0;
    last_cancel_start = -1;
    shortest_gap = 1 << 30;
    next_allowed = 0;
    burst = 0;
    last_launch = -1;
    stall_count = 0;
    last_cancel_stalls = 0;
    exact_checks = 0;
    exact_checks_fastest = 0;
    beat = 0;
    presenting = 0;
    rst = 1'b1;
    ord_framed = 1'b0;
    handoff.valid = 1'b0;
    gate_cancel.send_valid = 1'b0;
    m_ord_tready = 1'b1;
    m_rsp_tready = 1'b1;
    gap = 16'd6;
    repeat (3) @(negedge clk);
    rst = 1'b0;
    cycle = 0;

    while (cycles_left()) begin

      // Alternate the fastest gap with a random one
      if (cycle % 5000 == 0) begin
        gap = ((cycle / 5000) % 2 == 0) ? 16'd6 : 16'($urandom_range(20, 7));
        last_cancel_start = -1;
        $display("cycle %0d: gap %0d, %0d gate cancels seen", cycle, gap, cancels_seen);
      end

      // Complete this session's records; the session is held while gate cancels wait
      ord_framed = 1'b0;
      if (cycle >= next_allowed && chance(percent_record) != 0 && !stall_hold &&
          cancel_queue.size() == 0) begin
        automatic decision_t item;
        automatic int slot_cycle = cycle;
        while (slot_cycle % SESSIONS != SESSION) slot_cycle++;
        item.completed = cycle - 1;
        item.accept = chance(60) != 0;
        item.rec = random_record(0);
        at_handoff[slot_cycle+STAGE_HANDOFF] = item;
        last_launch = item.completed + DECISION_LATENCY;
        ord_framed = 1'b1;
        next_allowed = cycle + RECORD_SPACING;
      end

      // Hand decisions over at S+11
      handoff.valid = 1'b0;
      if (at_handoff.exists(cycle)) begin
        automatic decision_t item = at_handoff[cycle];
        handoff.valid = 1'b1;
        handoff.session = SESSION_W'(SESSION);
        handoff.accept = item.accept;
        handoff.rec = item.rec;
        handoff.launch = STAMP_W'(item.completed + DECISION_LATENCY);
        if (item.accept) due[item.completed+DECISION_LATENCY] = item;
        at_handoff.delete(cycle);
      end

      // Send gate cancels within the kill unit's credit, also for other sessions
      gate_cancel.send_valid = 1'b0;
      if (cycle % 300 == 0) burst = $urandom_range(8, 1);
      if (!handoff.valid && cancels_sent < cancels_wanted && burst != 0 && chance(50) != 0) begin
        automatic int outstanding = cancel_queue.size();
        automatic bit own = chance(70) != 0;
        if (!own || outstanding < CREDITS) begin
          gate_cancel.send_valid = 1'b1;
          gate_cancel.send_session = SESSION_W'(own ? SESSION : (SESSION + 1) % SESSIONS);
          gate_cancel.send_rec = random_record(1);
          if (own) begin
            cancel_queue.push_back(gate_cancel.send_rec);
            send_cycles.push_back(cycle);
            cancels_sent++;
            burst--;
          end
        end
      end

      m_ord_tready = chance(percent_stall) == 0;
      if (!m_ord_tready) stall_count++;
      m_rsp_tready = 1'b1;

      #1;
      if (cancel_started) started_count++;
      receive_beat();
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("ERROR watchdog");
        $fatal(1);
      end
      @(negedge clk);
    end

    $display("%0d gate cancels seen of %0d, %0d decisions forwarded, shortest gap %0d",
             cancels_seen, cancels_sent, decisions_seen, shortest_gap);
    $display("%0d back-to-back gaps checked exactly, %0d of them at gap 6", exact_checks,
             exact_checks_fastest);
    if (exact_checks_fastest < 20 || exact_checks < 50) begin
      $display("ERROR too few back-to-back gate cancels to check the gap");
      errors++;
    end
    if (cancels_seen != cancels_sent || started_count != cancels_sent || due.size() != 0) begin
      $display("ERROR %0d gate cancels seen, %0d started, %0d sent, %0d decisions missing",
               cancels_seen, started_count, cancels_sent, due.size());
      errors++;
    end
    if (decisions_seen < 1000) begin
      $display("ERROR no decision forwarded");
      errors++;
    end
    if (errors != 0) begin
      $display("ERROR %s failed with %0d errors", test_name, errors);
      $fatal(1);
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  end

  function automatic bit cycles_left();
    return cancels_sent < cancels_wanted || cancel_queue.size() != 0 || due.size() != 0 ||
        at_handoff.size() != 0 || beat != 0;
  endfunction

endmodule
