// Egress unit testbench

module tb_szp_egress;
  import szp_pkg::*;

  localparam int SESSIONS = 4;
  localparam int SESSION = 1;
  localparam int STREAMS = 2;
  localparam int ORD = 0;
  localparam int RSP = 1;
  localparam int HOLD_LEVEL = 3;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  typedef struct {
    logic [RECORD_W-1:0] rec;
    int                  due;
    int                  completed;
    bit                  cancel;
  } record_t;

  typedef struct {
    int                  session;
    bit                  accept;
    logic [RECORD_W-1:0] rec;
    int                  launch;
    int                  completed;
  } handoff_t;

  // Port-level model of one output stream
  class stream_model;
    record_t waiting     [$];
    record_t current;
    bit      presenting;
    int      beat;
    int      latency_min;
    int      latency_max;
    int      records;

    function new();
      reset();
      latency_min = 1 << 30;
      latency_max = 0;
      records = 0;
    endfunction

    function void reset();
      waiting.delete();
      presenting = 0;
      beat = 0;
    endfunction

    // Pick the record presented in this cycle
    function void begin_cycle(int cycle);
      if (!presenting && waiting.size() != 0 && waiting[0].due <= cycle) begin
        current = waiting.pop_front();
        presenting = 1;
        beat = 0;
        if (!current.cancel) begin
          records++;
          if (cycle - current.completed < latency_min) latency_min = cycle - current.completed;
          if (cycle - current.completed > latency_max) latency_max = cycle - current.completed;
        end
      end
    endfunction

    function void end_cycle(bit ready);
      if (presenting && ready) begin
        beat++;
        if (beat == RECORD_BEATS) presenting = 0;
      end
    endfunction

    // Records counted against the hold level in this cycle
    function int held();
      int count;
      count = 0;
      foreach (waiting[index]) if (!waiting[index].cancel) count++;
      if (presenting && beat < RECORD_BEATS - 1 && !current.cancel) count++;
      return count;
    endfunction

    // The output is free for a gate cancel once the last beat is about to be loaded
    function bit busy(int cycle, bit ready);
      if (presenting && (beat < RECORD_BEATS - 2 || (beat == RECORD_BEATS - 2 && !ready))) begin
        return 1;
      end
      foreach (waiting[index]) begin
        if (waiting[index].cancel || waiting[index].due <= cycle) return 1;
      end
      return 0;
    endfunction
  endclass

  logic clk;
  logic rst;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  szp_handoff_if handoff (.clk(clk));

  logic                                 ord_framed;
  logic                                 cancel_valid;
  order_rec_t                           cancel_rec;
  logic                                 cancel_ready;
  logic                                 window_free;
  logic                                 stall_hold;
  logic       [STREAMS-1:0]             m_tvalid;
  logic       [STREAMS-1:0]             m_tready;
  logic       [STREAMS-1:0][BEAT_W-1:0] m_tdata;
  logic       [STREAMS-1:0][KEEP_W-1:0] m_tkeep;
  logic       [STREAMS-1:0]             m_tlast;

  szp_egress #(
      .SESSION(SESSION)
  ) u_egress (
      .clk         (clk),
      .rst         (rst),
      .handoff     (handoff),
      .ord_framed  (ord_framed),
      .cancel_valid(cancel_valid),
      .cancel_rec  (cancel_rec),
      .cancel_ready(cancel_ready),
      .window_free (window_free),
      .stall_hold  (stall_hold),
      .m_ord_tvalid(m_tvalid[ORD]),
      .m_ord_tready(m_tready[ORD]),
      .m_ord_tdata (m_tdata[ORD]),
      .m_ord_tkeep (m_tkeep[ORD]),
      .m_ord_tlast (m_tlast[ORD]),
      .m_rsp_tvalid(m_tvalid[RSP]),
      .m_rsp_tready(m_tready[RSP]),
      .m_rsp_tdata (m_tdata[RSP]),
      .m_rsp_tkeep (m_tkeep[RSP]),
      .m_rsp_tlast (m_tlast[RSP])
  );

  string       test_name;
  int          records_wanted;
  int          percent_record;
  int          percent_accept;
  int          percent_stall       [ STREAMS];
  int          long_stall          [ STREAMS];
  int          percent_cancel;
  int          percent_reset;
  int          percent_spread;
  bit          exact_latency       [ STREAMS];

  stream_model model               [ STREAMS];
  handoff_t    handoffs            [int];
  bit          framed              [int];
  int          reserved            [int];
  int          next_allowed        [SESSIONS];
  int          stall_left          [ STREAMS];
  int          cycle;
  int          errors;
  int          completed;
  int          cancels;
  int          hold_cycles;
  int          free_cycles;
  int          resets;
  int          first_cycle_cancels;

  function automatic int chance(int percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  function automatic logic [RECORD_W-1:0] random_record();
    logic [RECORD_W-1:0] rec;
    for (int word = 0; word < RECORD_W / 32; word++) rec[32*word+:32] = $urandom();
    return rec;
  endfunction

  // Complete records in every session and schedule their hand-offs
  task automatic complete_records();
    for (int session = 0; session < SESSIONS; session++) begin
      if (completed < records_wanted && cycle >= next_allowed[session] && chance(
              percent_record
          ) != 0 && !(session == SESSION && stall_hold)) begin
        automatic int slot_cycle = cycle + 1;
        automatic handoff_t item;
        while (slot_cycle % SESSIONS != session) slot_cycle++;
        item.session = session;
        item.accept = chance(percent_accept) != 0;
        item.rec = random_record();
        item.launch = cycle + DECISION_LATENCY;
        item.completed = cycle;
        handoffs[slot_cycle+STAGE_HANDOFF] = item;
        if (session == SESSION) begin
          framed[cycle+1] = 1;
          completed++;
        end
        next_allowed[session] = cycle + RECORD_SPACING +
            ((chance(percent_spread) != 0) ? $urandom_range(6) : 0);
      end
    end
  endtask

  // Expected window, from the model's own reservations
  function automatic bit model_window();
    if (model[ORD].busy(cycle, m_tready[ORD])) return 0;
    foreach (reserved[launch]) begin
      if (launch > cycle && launch <= cycle + RECORD_BEATS + 1) return 0;
    end
    return 1;
  endfunction

  task automatic check_cycle();
    bit expect_hold;
    bit expect_window;

    // Check both streams beat by beat
    for (int stream = 0; stream < STREAMS; stream++) begin
      model[stream].begin_cycle(cycle);
      if (m_tvalid[stream] !== model[stream].presenting) begin
        $display("ERROR cycle %0d stream %0d: tvalid %b, model %b", cycle, stream,
                 m_tvalid[stream], model[stream].presenting);
        errors++;
      end else if (model[stream].presenting) begin
        automatic int beat = model[stream].beat;
        if (m_tdata[stream] !== model[stream].current.rec[BEAT_W*beat+:BEAT_W] ||
            m_tlast[stream] !== (beat == RECORD_BEATS - 1) || m_tkeep[stream] !== 8'hff) begin
          $display("ERROR cycle %0d stream %0d beat %0d: data %h last %b, model %h", cycle, stream,
                   beat, m_tdata[stream], m_tlast[stream],
                   model[stream].current.rec[BEAT_W*beat+:BEAT_W]);
          errors++;
        end
        if (beat == 0 && exact_latency[stream] && !model[stream].current.cancel &&
            cycle != model[stream].current.completed + DECISION_LATENCY) begin
          $display("ERROR cycle %0d stream %0d: record completed at %0d launched late", cycle,
                   stream, model[stream].current.completed);
          errors++;
        end
      end
    end

    // Check the hold and the gate cancel window
    expect_hold   = model[ORD].held() >= HOLD_LEVEL || model[RSP].held() >= HOLD_LEVEL;
    expect_window = model_window();
    if (stall_hold !== expect_hold) begin
      $display("ERROR cycle %0d: stall_hold %b, model %b", cycle, stall_hold, expect_hold);
      errors++;
    end
    if (window_free !== expect_window || cancel_ready !== expect_window) begin
      $display("ERROR cycle %0d: window_free %b cancel_ready %b, model %b", cycle, window_free,
               cancel_ready, expect_window);
      errors++;
    end
    if (stall_hold) hold_cycles++;
    if (window_free) free_cycles++;

    // Advance the model past this cycle's handshakes and hand-offs
    for (int stream = 0; stream < STREAMS; stream++) begin
      model[stream].end_cycle(m_tready[stream]);
    end
    if (handoffs.exists(cycle)) begin
      automatic handoff_t item = handoffs[cycle];
      if (item.session == SESSION) begin
        automatic record_t record;
        record.rec = item.rec;
        record.due = item.launch;
        record.completed = item.completed;
        record.cancel = 0;
        model[item.accept?ORD : RSP].waiting.push_back(record);
        if (!item.accept) reserved.delete(item.launch);
      end
      handoffs.delete(cycle);
    end
    if (framed.exists(cycle)) begin
      reserved[cycle-1+DECISION_LATENCY] = 1;
      framed.delete(cycle);
    end
    foreach (reserved[launch]) if (launch <= cycle) reserved.delete(launch);
    if (cancel_valid && expect_window) begin
      automatic record_t record;
      record.rec = cancel_rec;
      record.due = cycle + 2;
      record.completed = cycle;
      record.cancel = 1;
      model[ORD].waiting.push_front(record);
      cancels++;
      if (cycle == 0) first_cycle_cancels++;
    end
  endtask

  initial begin
    automatic int total_cycles = 0;
    automatic bit cancel_taken = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "egress_launch";
    records_wanted = 20_000;
    percent_record = 70;
    percent_accept = 50;
    percent_stall = '{0, 0};
    long_stall = '{0, 0};
    percent_cancel = 0;
    percent_reset = 0;
    percent_spread = 40;
    exact_latency = '{1, 1};
    case (test_name)
      "egress_launch": begin
        percent_record = 100;
        percent_spread = 0;
      end
      "egress_stall": begin
        percent_stall = '{30, 30};
        long_stall = '{2, 2};
        exact_latency = '{0, 0};
      end
      "egress_independence": begin
        long_stall = '{0, 5};
        percent_stall = '{0, 50};
        exact_latency = '{1, 0};
      end
      "egress_cancel": begin
        percent_cancel = 30;
        percent_record = 50;
        percent_accept = 60;
      end
      "egress_reset": begin
        percent_reset  = 1;
        percent_stall  = '{10, 10};
        percent_cancel = 10;
        exact_latency  = '{0, 0};
      end
      default: begin
        $display("ERROR unknown test %s", test_name);
        $fatal(1);
      end
    endcase
    $display("Running %s", test_name);

    for (int stream = 0; stream < STREAMS; stream++) begin
      model[stream] = new();
      stall_left[stream] = 0;
    end
    errors = 0;
    completed = 0;
    cancels = 0;
    hold_cycles = 0;
    free_cycles = 0;
    resets = 0;
    first_cycle_cancels = 0;
    cycle = 0;
    rst = 1'b1;
    ord_framed = 1'b0;
    cancel_valid = 1'b0;
    handoff.valid = 1'b0;
    m_tready = '1;
    foreach (next_allowed[session]) next_allowed[session] = 0;
    repeat (3) @(negedge clk);

    forever begin
      @(negedge clk);
      total_cycles++;
      if (total_cycles > WATCHDOG_CYCLES) begin
        $display("ERROR watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
        $fatal(1);
      end

      // Drive reset, also in mid-traffic
      if (cancel_taken) cancel_valid = 1'b0;
      cancel_taken = 0;
      rst = percent_reset != 0 && !rst && cycle > 30 && chance(percent_reset) != 0;
      if (rst) begin
        resets++;
        handoffs.delete();
        framed.delete();
        reserved.delete();
        foreach (next_allowed[session]) next_allowed[session] = 0;
        for (int stream = 0; stream < STREAMS; stream++) model[stream].reset();
        cancel_valid = 1'b0;
      end

      // Drive completions, hand-offs, gate cancels and sink readiness
      if (!rst) complete_records();
      ord_framed = !rst && framed.exists(cycle);
      if (!rst && handoffs.exists(cycle)) begin
        handoff.valid   = 1'b1;
        handoff.session = SESSION_W'(handoffs[cycle].session);
        handoff.accept  = handoffs[cycle].accept;
        handoff.rec     = handoffs[cycle].rec;
        handoff.launch  = STAMP_W'(handoffs[cycle].launch);
      end else begin
        handoff.valid   = 1'b0;
        handoff.session = SESSION_W'($urandom());
        handoff.accept  = 1'($urandom());
        handoff.rec     = random_record();
        handoff.launch  = STAMP_W'($urandom());
      end
      if (!cancel_valid && !rst && chance(percent_cancel) != 0) begin
        cancel_valid = 1'b1;
        cancel_rec   = random_record();
      end
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (stall_left[stream] > 0) begin
          stall_left[stream]--;
          m_tready[stream] = 1'b0;
        end else if (long_stall[stream] != 0 && $urandom_range(999) < long_stall[stream]) begin
          stall_left[stream] = $urandom_range(200, 20);
          m_tready[stream]   = 1'b0;
        end else begin
          m_tready[stream] = chance(percent_stall[stream]) == 0;
        end
      end

      #1;
      if (rst) begin
        cycle = 0;
      end else begin
        if (cancel_valid && window_free) cancel_taken = 1;
        check_cycle();
        cycle++;
      end

      if (total_cycles % 10_000 == 0) begin
        $display("cycle %0d: %0d completed, %0d/%0d out, errors %0d", total_cycles, completed,
                 model[ORD].records, model[RSP].records, errors);
      end
      if (completed >= records_wanted && handoffs.size() == 0 && !rst &&
          model[ORD].waiting.size() == 0 && model[RSP].waiting.size() == 0 &&
          !model[ORD].presenting && !model[RSP].presenting && !cancel_valid) begin
        break;
      end
    end

    // Summarize
    $display("%0d records completed, %0d forwarded, %0d rejected, %0d gate cancels", completed,
             model[ORD].records, model[RSP].records, cancels);
    $display("stall_hold high %0d cycles, window free %0d cycles, %0d resets", hold_cycles,
             free_cycles, resets);
    for (int stream = 0; stream < STREAMS; stream++) begin
      $display("stream %0d latency %0d..%0d", stream, model[stream].latency_min,
               model[stream].latency_max);
    end
    if (exact_latency[ORD] && exact_latency[RSP]) begin
      $display(
          "LATENCY min=%0d max=%0d",
          model[ORD].latency_min < model[RSP].latency_min ? model[ORD].latency_min : model[RSP].latency_min,
          model[ORD].latency_max > model[RSP].latency_max ? model[ORD].latency_max : model[RSP].latency_max);
    end
    if (model[ORD].records == 0 || model[RSP].records == 0 ||
        (percent_cancel != 0 && cancels == 0) ||
        (long_stall[RSP] != 0 && hold_cycles == 0) ||
        (percent_reset != 0 && (resets == 0 || first_cycle_cancels == 0)) ||
        (test_name == "egress_launch" && hold_cycles != 0)) begin
      $display("ERROR %s did not reach its cases", test_name);
      errors++;
    end
    if (errors != 0) begin
      $display("ERROR %s failed with %0d errors", test_name, errors);
      $fatal(1);
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
