// Decision unit testbench

module tb_szp_decision;
  import szp_pkg::*;

  localparam int COMBINATIONS = 4;
  localparam int SOURCES = 6;
  localparam int WATCHDOG_CYCLES = 1_000_000;

  typedef struct {
    bit                  slot_valid;
    bit                  ord_valid;
    bit                  exe_valid;
    bit                  gate;
    logic [1:0]          session;
    order_rec_t          rec;
    reason_e             framing;
    logic [STAMP_W-1:0]  launch;
    logic [EPOCH_W-1:0]  epoch;
    reason_e             verdict[SOURCES][COMBINATIONS];
    logic [HANDLE_W-1:0] handle;
    logic [GEN_W-1:0]    generation;
    order_rec_t          matched;
  } slot_t;

  logic clk;
  logic rst;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  szp_slot_if slot (.clk(clk));
  szp_lookup_if lookup (.clk(clk));
  szp_verdict_if static_verdict (.clk(clk));
  szp_verdict_if order_verdict (.clk(clk));
  szp_verdict_if exposure_verdict (.clk(clk));
  szp_verdict_if rate_verdict (.clk(clk));
  szp_verdict_if kill_verdict (.clk(clk));
  szp_order_ctx_if order_ctx (.clk(clk));
  szp_ledger_if ledger (.clk(clk));
  szp_handoff_if handoff (.clk(clk));
  szp_gate_cancel_if gate_cancel (.clk(clk));

  szp_decision u_decision (
      .clk             (clk),
      .rst             (rst),
      .slot            (slot),
      .lookup          (lookup),
      .static_verdict  (static_verdict),
      .order_verdict   (order_verdict),
      .exposure_verdict(exposure_verdict),
      .rate_verdict    (rate_verdict),
      .kill_verdict    (kill_verdict),
      .order_ctx       (order_ctx),
      .ledger          (ledger),
      .handoff         (handoff),
      .gate_cancel     (gate_cancel)
  );

  string test_name;
  int    slots_wanted;
  int    percent_order;
  int    percent_clean;
  int    percent_reset;
  int    percent_gate;
  int    gate_sent;
  int    gate_dropped;
  int    errors;
  int    accepts;
  int    rejects;
  int    resets;
  int    first_cycle_orders;
  int    by_history[COMBINATIONS][2];
  int    by_reason[int];

  slot_t slots[int];
  bit    accepted[int];
  int    cycle;

  function automatic int chance(int percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  function automatic reason_e checker_reason();
    return reason_e'($urandom_range(int'(REASON_CAPACITY_POSITIONS), int'(REASON_UNKNOWN_ACCOUNT)));
  endfunction

  // Build one slot with random lanes and verdicts
  function automatic slot_t make_slot(int at);
    slot_t item;
    logic [7:0] types[5] = '{TYPE_NEW, TYPE_CANCEL, TYPE_REPLACE, 8'h22, 8'h00};
    item.ord_valid = chance(percent_order) != 0;
    item.exe_valid = chance(40) != 0;
    item.slot_valid = item.ord_valid || item.exe_valid || (chance(10) != 0);
    item.session = 2'(at % MAX_SESSIONS);
    for (int word = 0; word < RECORD_W / 32; word++) item.rec[32*word+:32] = $urandom();
    item.rec.msg_type = types[(chance(85)!=0)?$urandom_range(2) : $urandom_range(4, 3)];
    item.gate = item.ord_valid && chance(percent_gate) != 0;
    item.rec.flags[FLAG_GATE_CANCEL] = item.gate;
    if (item.gate) item.rec.msg_type = TYPE_CANCEL;
    item.framing = (chance(85) != 0) ? REASON_NONE :
        reason_e'($urandom_range(int'(REASON_BAD_FIELD), int'(REASON_MALFORMED_LENGTH)));
    item.launch = STAMP_W'($urandom());
    item.epoch = {$urandom(), $urandom()};
    for (int source = 0; source < SOURCES; source++) begin
      automatic int style = $urandom_range(99);
      automatic reason_e shared = checker_reason();
      for (int combination = 0; combination < COMBINATIONS; combination++) begin
        if (style < percent_clean) begin
          item.verdict[source][combination] = REASON_NONE;
        end else if (style < percent_clean + (100 - percent_clean) / 2) begin
          item.verdict[source][combination] = shared;
        end else begin
          item.verdict[source][combination] = (chance(50) != 0) ? REASON_NONE : checker_reason();
        end
      end
    end
    item.handle = HANDLE_W'($urandom());
    item.generation = GEN_W'($urandom());
    for (int word = 0; word < RECORD_W / 32; word++) item.matched[32*word+:32] = $urandom();
    return item;
  endfunction

  // Lowest nonzero reason of the framing verdict and one combination
  function automatic reason_e model_reason(slot_t item, logic [1:0] combination);
    int best;
    best = 1 << REASON_W;
    if (item.framing != REASON_NONE && !item.gate) best = int'(item.framing);
    for (int source = 0; source < SOURCES; source++) begin
      // A gate cancel is judged by the order verdict (source 2) alone
      if (item.gate && source != 2) continue;
      if (item.verdict[source][combination] != REASON_NONE &&
          int'(item.verdict[source][combination]) < best) begin
        best = int'(item.verdict[source][combination]);
      end
    end
    return (best == 1 << REASON_W) ? REASON_NONE : reason_e'(best);
  endfunction

  // Expected hand-off record
  function automatic order_rec_t model_record(slot_t item, bit accept, reason_e reason);
    order_rec_t rec;
    rec = item.rec;
    rec.epoch = item.epoch[31:0];
    if (accept) begin
      rec.handle = item.handle;
      rec.generation = item.generation;
      rec.flags = 8'd0;
      rec.reason = 16'd0;
    end else begin
      case (item.rec.msg_type)
        TYPE_NEW: rec.msg_type = 8'h81;
        TYPE_CANCEL: rec.msg_type = 8'h82;
        TYPE_REPLACE: rec.msg_type = 8'h83;
        default: rec.msg_type = 8'h80;
      endcase
      rec.reason = reason;
      if ((item.rec.msg_type == TYPE_CANCEL || item.rec.msg_type == TYPE_REPLACE) &&
          item.framing == REASON_NONE) begin
        rec.handle = item.handle;
        rec.generation = item.generation;
      end else begin
        rec.handle = '0;
        rec.generation = '0;
      end
    end
    return rec;
  endfunction

  initial begin
    automatic int total_cycles = 0;
    automatic int generated = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "decision_random";
    slots_wanted  = 20_000;
    percent_order = 70;
    percent_clean = 80;
    percent_reset = 0;
    percent_gate = 0;
    gate_sent = 0;
    gate_dropped = 0;
    case (test_name)
      "decision_random": ;
      "decision_priority": percent_clean = 30;
      "decision_history": begin
        percent_order = 90;
        percent_clean = 90;
      end
      "decision_reset": begin
        percent_reset = 1;
        percent_gate  = 10;
      end
      "decision_gate_cancel": begin
        percent_gate  = 40;
        percent_clean = 60;
      end
      default: begin
        $display("ERROR unknown test %s", test_name);
        $fatal(1);
      end
    endcase
    $display("Running %s", test_name);
    errors = 0;
    accepts = 0;
    rejects = 0;
    resets = 0;
    first_cycle_orders = 0;
    foreach (by_history[history, outcome]) by_history[history][outcome] = 0;
    rst = 1'b1;
    cycle = 0;
    slot.slot_valid = 1'b0;
    slot.ord_valid = 1'b0;
    slot.exe_valid = 1'b0;
    slot.rb_valid = 1'b0;
    repeat (3) @(negedge clk);

    forever begin
      @(negedge clk);
      total_cycles++;
      if (total_cycles > WATCHDOG_CYCLES) begin
        $display("ERROR watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
        $fatal(1);
      end

      // Drive reset, also in mid-traffic
      rst = (percent_reset != 0 && !rst && cycle > 12 && chance(percent_reset) != 0);
      if (rst) begin
        resets++;
        slots.delete();
        accepted.delete();
      end

      // Drive the slot and the stage 9 and L inputs of earlier slots
      if (!rst && generated < slots_wanted) begin
        slots[cycle] = make_slot(cycle);
        generated++;
      end else begin
        slot_t idle;
        idle = make_slot(cycle);
        idle.slot_valid = 0;
        idle.ord_valid = 0;
        idle.exe_valid = 0;
        slots[cycle] = idle;
      end
      slot.slot_valid = slots[cycle].slot_valid;
      slot.session    = slots[cycle].session;
      slot.ord_valid  = slots[cycle].ord_valid;
      slot.exe_valid  = slots[cycle].exe_valid;
      slot.ord        = slots[cycle].rec;
      slot.ord_reason = slots[cycle].framing;
      slot.ord_launch = slots[cycle].launch;
      slot.ord_epoch  = slots[cycle].epoch;
      if (cycle == 0 && slots[cycle].ord_valid) first_cycle_orders++;

      if (slots.exists(cycle - STAGE_VERDICT)) begin
        automatic slot_t item = slots[cycle-STAGE_VERDICT];
        for (int combination = 0; combination < COMBINATIONS; combination++) begin
          lookup.ord_reason[combination]       = item.verdict[0][combination];
          static_verdict.reason[combination]   = item.verdict[1][combination];
          order_verdict.reason[combination]    = item.verdict[2][combination];
          exposure_verdict.reason[combination] = item.verdict[3][combination];
          rate_verdict.reason[combination]     = item.verdict[4][combination];
          kill_verdict.reason[combination]     = item.verdict[5][combination];
        end
      end else begin
        lookup.ord_reason = {4{checker_reason()}};
        static_verdict.reason = {4{checker_reason()}};
        order_verdict.reason = {4{checker_reason()}};
        exposure_verdict.reason = {4{checker_reason()}};
        rate_verdict.reason = {4{checker_reason()}};
        kill_verdict.reason = {4{checker_reason()}};
      end
      if (slots.exists(cycle - STAGE_LEDGER)) begin
        order_ctx.handle     = slots[cycle-STAGE_LEDGER].handle;
        order_ctx.generation = slots[cycle-STAGE_LEDGER].generation;
        order_ctx.matched    = slots[cycle-STAGE_LEDGER].matched;
      end else begin
        for (int word = 0; word < RECORD_W / 32; word++) order_ctx.matched[32*word+:32] = $urandom();
        order_ctx.handle     = HANDLE_W'($urandom());
        order_ctx.generation = GEN_W'($urandom());
      end

      #1;
      if (rst) begin
        cycle = 0;
        slots.delete();
      end else begin
        check_cycle();
        cycle++;
      end

      if (total_cycles % 20_000 == 0) begin
        $display("cycle %0d: %0d accepts, %0d rejects, errors %0d", total_cycles, accepts, rejects,
                 errors);
      end
      if (generated >= slots_wanted && slots.size() <= STAGE_HANDOFF + 4 && !rst) break;
    end

    // Summarize
    $display("%0d accepts, %0d rejects, %0d resets, %0d orders in the first cycle after reset",
             accepts, rejects, resets, first_cycle_orders);
    for (int history = 0; history < COMBINATIONS; history++) begin
      $display("history %0d: %0d accepted, %0d rejected", history, by_history[history][1],
               by_history[history][0]);
      if (percent_clean >= 80 && (by_history[history][1] == 0 || by_history[history][0] == 0)) begin
        $display("ERROR history %0d not covered both ways", history);
        errors++;
      end
    end
    foreach (by_reason[reason]) $display("  reason %0d: %0d", reason, by_reason[reason]);
    $display("%0d gate cancels sent to egress, %0d dropped", gate_sent, gate_dropped);
    if (percent_gate != 0 && (gate_sent == 0 || gate_dropped == 0)) begin
      $display("ERROR gate cancels not covered both ways");
      errors++;
    end
    if (by_reason.size() < 30 || (percent_reset != 0 && first_cycle_orders == 0)) begin
      $display("ERROR reasons or reset cases not covered");
      errors++;
    end
    if (errors != 0) begin
      $display("ERROR %s failed with %0d errors", test_name, errors);
      $fatal(1);
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  end

  // Check the ledger broadcast and the hand-off of one cycle
  task automatic check_cycle();
    begin
      automatic int at = cycle - STAGE_LEDGER;
      automatic bit exists = slots.exists(at);
      automatic slot_t item;
      automatic logic [1:0] history;
      automatic reason_e reason;
      automatic bit accept;
      if (exists) item = slots[at];
      else item.ord_valid = 0;
      if (!exists) begin
        item.slot_valid = 0;
        item.exe_valid  = 0;
      end
      history = {
        accepted.exists(at - 2) && accepted[at-2], accepted.exists(at - 1) && accepted[at-1]
      };
      reason = exists ? model_reason(item, history) : REASON_NONE;
      accept = item.ord_valid && reason == REASON_NONE;
      accepted[at] = accept;
      if (ledger.slot_valid !== item.slot_valid || ledger.ord_valid !== item.ord_valid ||
            ledger.exe_valid !== item.exe_valid || ledger.ord_accept !== accept ||
            (item.slot_valid && ledger.session !== item.session) ||
            ledger.ord_reason !== (item.ord_valid ? reason : REASON_NONE)) begin
        $display("ERROR cycle %0d: ledger %b%b%b accept %b reason %0d, model %b%b%b %b %0d", cycle,
                 ledger.slot_valid, ledger.ord_valid, ledger.exe_valid, ledger.ord_accept,
                 ledger.ord_reason, item.slot_valid, item.ord_valid, item.exe_valid, accept,
                 reason);
        errors++;
      end
      if (gate_cancel.drop_valid !== (item.ord_valid && item.gate && !accept) ||
          (gate_cancel.drop_valid && gate_cancel.drop_session !== item.session)) begin
        $display("ERROR cycle %0d: gate cancel drop %b session %0d", cycle, gate_cancel.drop_valid,
                 gate_cancel.drop_session);
        errors++;
      end
      if (gate_cancel.drop_valid) gate_dropped++;
      if (item.ord_valid) begin
        by_history[history][accept]++;
        if (by_reason.exists(int'(reason))) by_reason[int'(reason)]++;
        else by_reason[int'(reason)] = 1;
      end
    end

    // Check the hand-off of the slot one stage later
    begin
      automatic int at = cycle - STAGE_HANDOFF;
      automatic bit expect_valid = slots.exists(at) && slots[at].ord_valid && !slots[at].gate;
      automatic bit expect_send = slots.exists(at) && slots[at].ord_valid && slots[at].gate &&
          accepted[at];
      if (gate_cancel.send_valid !== expect_send) begin
        $display("ERROR cycle %0d: gate cancel send %b, model %b", cycle, gate_cancel.send_valid,
                 expect_send);
        errors++;
      end else if (expect_send) begin
        automatic order_rec_t rec = slots[at].matched;
        rec.msg_type = TYPE_CANCEL;
        rec.tif = '0;
        rec.seq_num = '0;
        rec.reason = '0;
        rec.epoch = '0;
        rec.reserved = '0;
        rec.flags = 8'h01;
        if (gate_cancel.send_session !== slots[at].session || gate_cancel.send_rec !== rec) begin
          $display("ERROR cycle %0d: gate cancel session %0d rec %h, model %0d %h", cycle,
                   gate_cancel.send_session, gate_cancel.send_rec, slots[at].session, rec);
          errors++;
        end
        gate_sent++;
      end
      if (handoff.valid !== expect_valid) begin
        $display("ERROR cycle %0d: hand-off valid %b, model %b", cycle, handoff.valid,
                 expect_valid);
        errors++;
      end else if (expect_valid) begin
        automatic slot_t item = slots[at];
        automatic
        logic [1:0]
        history = {
          accepted.exists(at - 2) && accepted[at-2], accepted.exists(at - 1) && accepted[at-1]
        };
        automatic reason_e reason = model_reason(item, history);
        automatic bit accept = accepted[at];
        automatic order_rec_t rec = model_record(item, accept, reason);
        if (handoff.accept !== accept || handoff.session !== item.session ||
              handoff.launch !== item.launch || handoff.rec !== rec) begin
          $display("ERROR cycle %0d: hand-off accept %b launch %0d rec %h", cycle, handoff.accept,
                   handoff.launch, handoff.rec);
          $display("ERROR cycle %0d: model    accept %b launch %0d rec %h", cycle, accept,
                   item.launch, rec);
          errors++;
        end
        if (accept) accepts++;
        else rejects++;
      end
      if (slots.exists(at - 4)) begin
        slots.delete(at - 4);
        accepted.delete(at - 4);
      end
    end
  endtask

endmodule
