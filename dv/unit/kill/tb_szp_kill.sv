// Kill unit testbench

module tb_szp_kill
  import szp_pkg::*;
#(
    parameter int NUM_HANDLES = 8192
);

  localparam int NUM_SESSIONS = 4;
  localparam int NUM_ACCOUNTS = 256;
  localparam int ACCOUNT_W = $clog2(NUM_ACCOUNTS);
  localparam int STEP_HANDLES = (NUM_HANDLES >= 512) ? 512 : NUM_HANDLES;
  localparam int ROWS = NUM_HANDLES / STEP_HANDLES;
  localparam int CREDITS = 4;
  localparam int WATCHDOG_CYCLES = 3_000_000;

  typedef struct {
    int session;
    int account;
    int generation;
  } order_t;

  typedef struct {
    bit valid;
    bit accept;
    bit cancel;
    int session;
    int account;
    int handle;
    int generation;
  } pending_t;

  typedef struct {
    int session;
    int handle;
    int generation;
    int account;
    int due;
    bit drop;
  } flight_t;

  typedef struct {
    bit valid;
    int session;
    int account;
    int handle;
    int generation;
    int completion;
    bit refusal;
    bit cancel;
  } tap_t;

  logic clk;
  logic rst;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  szp_slot_if slot (.clk(clk));
  szp_ledger_if ledger (.clk(clk));
  szp_order_ctx_if order_ctx (.clk(clk));
  szp_verdict_if verdict (.clk(clk));
  szp_gate_cancel_if #(.NUM_SESSIONS(NUM_SESSIONS)) gate_cancel (.clk(clk));
  szp_recancel_if recancel (.clk(clk));

  logic                           free_valid;
  logic [HANDLE_W-1:0]            free_handle;
  logic [NUM_SESSIONS-1:0]        link_up;
  logic                           global_killed;
  logic [NUM_SESSIONS-1:0]        session_killed;
  logic                           account_command;
  logic                           account_kill;
  logic [ACCOUNT_W-1:0]           account;
  logic [NUM_SESSIONS-1:0]        cancel_on_disconnect;
  logic [NUM_SESSIONS-1:0]        disconnect;
  logic                           busy;
  logic                           done;
  logic                           done_event;
  logic [NUM_SESSIONS-1:0]        waiting;
  logic [NUM_SESSIONS-1:0]        order_hold;
  logic [NUM_SESSIONS-1:0]        report_hold;
  logic                           account_waiting;
  logic [3:0]                     accounts_waiting;
  logic                           init_busy;
  logic                           cancel_hold;

  szp_kill #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_ACCOUNTS(NUM_ACCOUNTS),
      .NUM_HANDLES (NUM_HANDLES)
  ) u_kill (
      .clk                 (clk),
      .rst                 (rst),
      .slot                (slot),
      .ledger              (ledger),
      .order_ctx           (order_ctx),
      .recancel            (recancel),
      .free_valid          (free_valid),
      .free_handle         (free_handle),
      .link_up             (link_up),
      .global_killed       (global_killed),
      .session_killed      (session_killed),
      .account_command     (account_command),
      .account_kill        (account_kill),
      .account             (account),
      .cancel_on_disconnect(cancel_on_disconnect),
      .disconnect          (disconnect),
      .busy                (busy),
      .done                (done),
      .done_event          (done_event),
      .waiting             (waiting),
      .order_hold          (order_hold),
      .report_hold         (report_hold),
      .account_waiting     (account_waiting),
      .accounts_waiting    (accounts_waiting),
      .verdict             (verdict),
      .gate_cancel         (gate_cancel),
      .cancel_hold         (cancel_hold),
      .init_busy           (init_busy)
  );

  string    test_name;
  string    scenario;
  int       cycle;
  int       errors;
  int       seed;

  // Model of live orders and of the records on their way to L
  order_t   live          [int];
  int       generation    [int];
  int       free_handles  [$];
  pending_t at_ledger     [int];
  int       freeing       [int];

  // Gate cancels seen and expected
  flight_t  in_flight     [$];
  int       offered       [NUM_SESSIONS][$];
  int       expected      [NUM_SESSIONS][$];
  int       cancels;
  int       dropped;
  int       returned      [NUM_SESSIONS];
  int       done_events;
  int       return_delay;
  int       drop_percent;
  int       hold_percent;

  // Egress pacing for the bound check, off while pace_gap is 0. Session s is paced at
  // pace_gap + s * pace_step.
  int       pace_gap;
  int       pace_step;
  int       last_start    [NUM_SESSIONS];
  int       starts        [NUM_SESSIONS][$];

  // Kill state history for the verdict model
  bit       global_history [int];
  int       session_history[int];
  int       account_events [$][3];
  int       verdicts_killed;
  int       verdicts_passed;
  int       verdict_due    [int][2];

  function automatic int chance(int percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  // Drive idle inputs
  task automatic idle_inputs();
    slot.slot_valid = 1'b0;
    slot.ord_valid = 1'b0;
    slot.exe_valid = 1'b0;
    slot.rb_valid = 1'b0;
    slot.ord = '0;
    slot.session = '0;
    slot.ord_launch = '0;
    slot.exe = '0;
    slot.exe_reason = REASON_NONE;
    slot.exe_launch = '0;
    recancel.valid = 1'b0;
    recancel.cancel = 1'b0;
    recancel.session = '0;
    recancel.account = '0;
    recancel.handle = '0;
    recancel.generation = '0;
    recancel.launch = '0;
    ledger.slot_valid = 1'b0;
    ledger.ord_valid = 1'b0;
    ledger.ord_accept = 1'b0;
    ledger.session = '0;
    ledger.exe_valid = 1'b0;
    ledger.ord_reason = REASON_NONE;
    order_ctx.handle = '0;
    order_ctx.generation = '0;
    free_valid = 1'b0;
    free_handle = '0;
    gate_cancel.take = '0;
    gate_cancel.drop_valid = 1'b0;
    gate_cancel.drop_session = '0;
    gate_cancel.started = '0;
  endtask

  // One clock: drive at the negative edge, check after it settles
  task automatic step();
    @(posedge clk);
    cancel_hold = chance(hold_percent) != 0;
    #1;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  endtask

  // Reset the design and the model
  task automatic reset_all();
    rst = 1'b1;
    cancel_hold = 1'b0;
    idle_inputs();
    global_killed = 1'b0;
    session_killed = '0;
    account_command = 1'b0;
    account_kill = 1'b0;
    account = '0;
    link_up = '0;
    cancel_on_disconnect = '0;
    repeat (3) @(posedge clk);
    #1;
    rst = 1'b0;
    cycle = 0;
    live.delete();
    at_ledger.delete();
    freeing.delete();
    in_flight.delete();
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      offered[s].delete();
      expected[s].delete();
      starts[s].delete();
      last_start[s] = -1000;
    end
    global_history.delete();
    session_history.delete();
    account_events.delete();
    verdict_due.delete();
  endtask

  // Wait for the summary and account table to clear
  task automatic wait_init();
    int start;
    start = cycle;
    while (init_busy) begin
      cycle_body();
      step();
    end
    $display("cycle %0d: initialization took %0d cycles", cycle, cycle - start);
  endtask

  // Pick a free handle, clustered in a few summary rows when asked
  function automatic int pick_handle(int low, int high);
    int handle;
    for (int attempt = 0; attempt < 1000; attempt++) begin
      handle = $urandom_range(high, low);
      if (!live.exists(handle) && !freeing.exists(handle)) begin
        bit in_flight_handle = 0;
        foreach (at_ledger[at]) if (at_ledger[at].handle == handle) in_flight_handle = 1;
        if (!in_flight_handle) return handle;
      end
    end
    return -1;
  endfunction

  // Present a new order at its slot; it is accepted at L ten cycles later
  task automatic new_order(int session, int account_number, int handle);
    pending_t item;
    slot.slot_valid = 1'b1;
    slot.ord_valid = 1'b1;
    slot.session = SESSION_W'(session);
    slot.ord = '0;
    slot.ord.msg_type = TYPE_NEW;
    slot.ord.session = SESSION_FIELD_W'(session);
    slot.ord.account = ACCOUNT_FIELD_W'(account_number);
    slot.ord_launch = STAMP_W'(cycle - 1 + DECISION_LATENCY);
    item.valid = 1;
    item.accept = 1;
    item.cancel = 0;
    item.session = session;
    item.account = account_number;
    item.handle = handle;
    if (!generation.exists(handle)) generation[handle] = 0;
    else generation[handle] = (generation[handle] + 1) % 256;
    item.generation = generation[handle];
    at_ledger[cycle+STAGE_LEDGER] = item;
  endtask

  // Drive the L stage, frees and the gate-cancel returns of this cycle
  task automatic cycle_body();
    if (at_ledger.exists(cycle)) begin
      automatic pending_t item = at_ledger[cycle];
      ledger.slot_valid = 1'b1;
      ledger.ord_valid = 1'b1;
      ledger.ord_accept = item.accept;
      ledger.session = SESSION_W'(item.session);
      order_ctx.handle = HANDLE_W'(item.handle);
      order_ctx.generation = GEN_W'(item.generation);
      if (item.accept && !item.cancel) begin
        live[item.handle] = '{session: item.session, account: item.account,
                              generation: item.generation};
      end
      at_ledger.delete(cycle);
    end
    if (freeing.exists(cycle)) begin
      free_valid = 1'b1;
      free_handle = HANDLE_W'(freeing[cycle]);
      live.delete(freeing[cycle]);
      freeing.delete(cycle);
    end

    // Return credits after a delay, as the egress or the decision would
    for (int index = 0; index < in_flight.size(); index++) begin
      if (in_flight[index].due == cycle) begin
        if (in_flight[index].drop) begin
          gate_cancel.drop_valid = 1'b1;
          gate_cancel.drop_session = SESSION_W'(in_flight[index].session);
          dropped++;
        end else begin
          gate_cancel.started[in_flight[index].session] = 1'b1;
          starts[in_flight[index].session].push_back(cycle);
        end
        returned[in_flight[index].session]++;
        in_flight.delete(index);
        break;
      end
    end
  endtask

  // Take offered gate cancels like the slot issue does, one session a cycle
  task automatic take_offers();
    int session;
    session = cycle % NUM_SESSIONS;
    if (gate_cancel.offer_valid[session] && !slot.ord_valid) begin
      automatic flight_t item;
      automatic int outstanding = 0;
      foreach (in_flight[index]) if (in_flight[index].session == session) outstanding++;
      if (outstanding >= CREDITS) begin
        $display("ERROR cycle %0d: session %0d offered with %0d gate cancels in flight", cycle,
                 session, outstanding);
        errors++;
      end
      item.session = session;
      item.handle = int'(gate_cancel.offer_handle[session]);
      item.generation = int'(gate_cancel.offer_generation[session]);
      item.account = int'(gate_cancel.offer_account[session]);
      item.due = cycle + STAGE_LEDGER + $urandom_range(return_delay, 1);
      if (pace_gap > 0 && item.due < last_start[session] + pace_gap + session * pace_step) begin
        item.due = last_start[session] + pace_gap + session * pace_step;
      end
      while (due_taken(item.due)) item.due++;
      last_start[session] = item.due;
      item.drop = chance(drop_percent) != 0;
      gate_cancel.take[session] = 1'b1;
      in_flight.push_back(item);
      offered[session].push_back(item.handle);
      cancels++;
      if (!live.exists(item.handle) || live[item.handle].session != session ||
          live[item.handle].generation != item.generation ||
          live[item.handle].account != item.account) begin
        $display("ERROR cycle %0d: gate cancel for handle %0d generation %0d account %0d names no such live order",
                 cycle, item.handle, item.generation, item.account);
        errors++;
      end
    end
  endtask

  function automatic bit due_taken(int due);
    foreach (in_flight[index]) if (in_flight[index].due == due) return 1;
    return 0;
  endfunction

  // Expected gate cancels of a target, in ascending handle order per session
  task automatic expect_target(bit all, int sessions, int account_number);
    int handles[$];
    foreach (live[handle]) handles.push_back(handle);
    handles.sort();
    foreach (handles[index]) begin
      automatic order_t order = live[handles[index]];
      if (all || sessions[order.session] || (account_number >= 0 && order.account == account_number))
      begin
        expected[order.session].push_back(handles[index]);
      end
    end
  endtask

  // Compare what was offered with what was expected
  task automatic compare_offers(string what);
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (offered[s].size() != expected[s].size()) begin
        $display("ERROR %s: session %0d offered %0d gate cancels, model %0d", what, s,
                 offered[s].size(), expected[s].size());
        errors++;
      end else begin
        foreach (expected[s][index]) begin
          if (offered[s][index] != expected[s][index]) begin
            $display("ERROR %s: session %0d gate cancel %0d for handle %0d, model %0d", what, s,
                     index, offered[s][index], expected[s][index]);
            errors++;
            break;
          end
        end
      end
      offered[s].delete();
      expected[s].delete();
    end
  endtask

  // Run cycles until the kill has finished, checking the status outputs. Background orders
  // outside the target share the summary rows with the target's orders during the sweep.
  task automatic drain(string what, int limit, int background_session = -1,
                       int background_account = -1, int low = 0);
    int start;
    int background[$];
    start = cycle;
    while (busy || waiting != '0 || in_flight.size() != 0) begin
      idle_inputs();
      cycle_body();
      take_offers();
      if (background_account >= 0 && chance(40) != 0) begin
        automatic int handle = pick_handle(low, low + 63);
        if (handle >= 0) begin
          new_order(background_session, background_account, handle);
          background.push_back(handle);
        end
      end
      if (background.size() != 0 && chance(30) != 0) begin
        automatic int when = cycle + 1;
        automatic int index = $urandom_range(background.size() - 1);
        if (!freeing.exists(when) && live.exists(background[index])) begin
          freeing[when] = background[index];
          background.delete(index);
        end
      end
      check_status();
      step();
      if (cycle - start > limit) begin
        $display("ERROR %s: kill not finished after %0d cycles", what, limit);
        errors++;
        return;
      end
    end
    idle_inputs();
    if (done_event) done_events++;
    step();
    if (!done) begin
      $display("ERROR %s: done not set after the kill finished", what);
      errors++;
    end
    $display("cycle %0d: %s finished in %0d cycles", cycle, what, cycle - start);
  endtask

  // Waiting is set exactly while a session has gate cancels buffered or in flight
  task automatic check_status();
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      automatic bit outstanding = 0;
      foreach (in_flight[index]) if (in_flight[index].session == s) outstanding = 1;
      if (outstanding && !waiting[s]) begin
        $display("ERROR cycle %0d: session %0d has gate cancels in flight but is not waiting",
                 cycle, s);
        errors++;
      end
    end
    if (done_event) done_events++;
  endtask

  // Run idle cycles until the last orders have passed L
  task automatic settle();
    for (int count = 0; count < STAGE_LEDGER + 4; count++) begin
      idle_inputs();
      cycle_body();
      step();
    end
  endtask

  // Write a kill in this cycle; the unit sees the register from the next one
  task automatic kill_global();
    global_killed = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "kill_unit_summary";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = test_name;
    errors = 0;
    cancels = 0;
    dropped = 0;
    done_events = 0;
    return_delay = 12;
    drop_percent = 10;
    hold_percent = (scenario == "kill_unit_summary") ? 20 : 0;
    pace_gap = 0;
    pace_step = 0;
    $display("Running %s (%s) with %0d handles", test_name, scenario, NUM_HANDLES);
    reset_all();
    wait_init();

    case (scenario)
      "kill_unit_summary": run_summary();
      "kill_unit_sweep": run_sweep_timing();
      "kill_unit_verdict": run_verdict();
      "kill_unit_reset": run_reset();
      "kill_unit_disconnect": run_disconnect();
      "kill_unit_overlap": run_overlap();
      "kill_unit_hold": run_hold();
      "kill_unit_cross": run_cross();
      "kill_unit_accounts": run_accounts();
      "kill_unit_spread": run_spread();
      "kill_unit_recancel": run_recancel();
      "kill_unit_pending": run_pending();
      "kill_unit_refusals": run_refusals();
      "kill_unit_reads": run_reads();
      default: begin
        $display("ERROR unknown scenario %s", scenario);
        $fatal(1);
      end
    endcase

    $display("%0d gate cancels offered, %0d returned as dropped, %0d done events", cancels,
             dropped, done_events);
    if (errors != 0) begin
      $display("ERROR %s failed with %0d errors", test_name, errors);
      $fatal(1);
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  end

  // Fill rows with orders allocated and freed around each other, then kill
  task automatic run_summary();
    for (int round = 0; round < 12; round++) begin
      automatic int kind = round % 3;
      automatic int target_session = $urandom_range(NUM_SESSIONS - 1);
      automatic int target_account = $urandom_range(7);
      automatic int low = $urandom_range(NUM_HANDLES / 64 - 1) * 64;
      automatic int traffic = 3000;
      $display("cycle %0d: round %0d, %0d live orders", cycle, round, live.size());

      // Dense traffic in 64 handles, so that neighbours share summary rows
      for (int step_index = 0; step_index < traffic; step_index++) begin
        idle_inputs();
        cycle_body();
        if (chance(60) != 0) begin
          automatic int handle = pick_handle(low, low + 63);
          if (handle >= 0) new_order($urandom_range(NUM_SESSIONS - 1), $urandom_range(7), handle);
        end
        if (chance(50) != 0 && live.size() != 0) begin
          automatic int handles[$];
          automatic int when = cycle + $urandom_range(3);
          foreach (live[handle]) handles.push_back(handle);
          if (!freeing.exists(when)) begin
            automatic int handle = handles[$urandom_range(handles.size() - 1)];
            automatic bit queued = 0;
            foreach (freeing[at]) if (freeing[at] == handle) queued = 1;
            if (!queued) freeing[when] = handle;
          end
        end
        step();
      end

      // Let every order reach L, then kill
      settle();
      idle_inputs();
      case (kind)
        0: begin
          expect_target(0, 1 << target_session, -1);
          session_killed[target_session] = 1'b1;
        end
        1: begin
          expect_target(0, 0, target_account);
          account_command = 1'b1;
          account_kill = 1'b1;
          account = ACCOUNT_W'(target_account);
        end
        default: begin
          expect_target(1, 0, -1);
          global_killed = 1'b1;
        end
      endcase
      step();
      account_command = 1'b0;
      if (kind == 0) begin
        drain($sformatf("round %0d kill kind %0d", round, kind), 20_000,
              (target_session + 1) % NUM_SESSIONS, 20, low);
      end else if (kind == 1) begin
        drain($sformatf("round %0d kill kind %0d", round, kind), 20_000,
              $urandom_range(NUM_SESSIONS - 1), 8 + target_account, low);
      end else begin
        drain($sformatf("round %0d kill kind %0d", round, kind), 20_000);
      end

      // Let the background orders still on their way reach L
      settle();
      compare_offers($sformatf("round %0d", round));

      // Release the kill and let the cancelled orders go terminal
      global_killed = 1'b0;
      session_killed = '0;
      account_command = 1'b1;
      account_kill = 1'b0;
      idle_inputs();
      step();
      account_command = 1'b0;
    end
    if (done_events != 12) begin
      $display("ERROR %0d done events for 12 kills", done_events);
      errors++;
    end
  endtask

  // Place live orders on the highest handles and time the sweep
  task automatic run_sweep_timing();
    int start;
    int first_read;
    int sweep_cycles;
    drop_percent = 0;
    for (int index = 0; index < 40; index++) begin
      idle_inputs();
      cycle_body();
      new_order(index % NUM_SESSIONS, 3, NUM_HANDLES - 1 - 7 * index);
      step();
    end
    settle();
    expect_target(0, 0, 3);
    idle_inputs();
    account_command = 1'b1;
    account_kill = 1'b1;
    account = 3;
    start = cycle;
    step();
    account_command = 1'b0;
    first_read = -1;
    sweep_cycles = 0;
    while (busy || waiting != '0 || in_flight.size() != 0) begin
      idle_inputs();
      cycle_body();
      take_offers();
      if (u_kill.sweep_read[0] && first_read < 0) first_read = cycle;
      if (u_kill.sweep_running) sweep_cycles++;
      step();
      if (cycle - start > 20_000) break;
    end
    idle_inputs();
    step();
    $display("sweep: first row read %0d cycles after the command, %0d cycles reading %0d rows",
             first_read - start, sweep_cycles, ROWS);
    if (first_read - start != KILL_SWEEP_START - 1) begin
      $display("ERROR sweep started %0d cycles after the command, expected %0d",
               first_read - start, KILL_SWEEP_START - 1);
      errors++;
    end
    // Every further match of a session in one block costs that session a cycle
    begin
      automatic int extra = 0;
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        automatic int own = 0;
        for (int block = 0; block < ROWS; block++) begin
          automatic int count = 0;
          foreach (expected[s][index]) if (expected[s][index] / STEP_HANDLES == block) count++;
          if (count > 1) own += count - 1;
        end
        if (own > extra) extra = own;
      end
      $display("sweep: %0d cycles allowed for %0d rows and their matches", ROWS + extra + 1,
               ROWS);
      if (sweep_cycles > ROWS + extra + 1 || sweep_cycles < ROWS) begin
        $display("ERROR sweep took %0d cycles for %0d rows", sweep_cycles, ROWS);
        errors++;
      end
    end
    compare_offers("high handles");
  endtask

  // Random kills and releases against records completing around them
  task automatic run_verdict();
    for (int step_index = 0; step_index < 20_000; step_index++) begin
      automatic int completion;
      idle_inputs();
      cycle_body();
      account_command = 1'b0;

      // Change the kill registers now and then
      if (chance(3) != 0) global_killed = chance(30) != 0;
      if (chance(3) != 0) session_killed = NUM_SESSIONS'($urandom());
      if (chance(4) != 0) begin
        account_command = 1'b1;
        account_kill = chance(50) != 0 && !account_waiting;
        account = ACCOUNT_W'($urandom_range(3));
        account_events.push_back('{cycle, int'(account), int'(account_kill)});
      end
      global_history[cycle] = global_killed;
      session_history[cycle] = int'(session_killed);

      // Present a record that completed one to four cycles ago
      if (chance(70) != 0) begin
        automatic int session = $urandom_range(NUM_SESSIONS - 1);
        automatic int account_number = (chance(50) != 0) ? $urandom_range(3)
            : $urandom_range(NUM_ACCOUNTS - 1);
        automatic logic [TYPE_W-1:0] kinds[3] = '{TYPE_NEW, TYPE_CANCEL, TYPE_REPLACE};
        completion = cycle - $urandom_range(4, 1);
        slot.slot_valid = 1'b1;
        slot.ord_valid = 1'b1;
        slot.session = SESSION_W'(session);
        slot.ord = '0;
        slot.ord.msg_type = kinds[$urandom_range(2)];
        slot.ord.account = ACCOUNT_FIELD_W'(account_number);
        slot.ord.flags[FLAG_GATE_CANCEL] = chance(10) != 0;
        slot.ord_launch = STAMP_W'(completion + DECISION_LATENCY);
        verdict_due[cycle+STAGE_VERDICT] = '{completion, session * 1000 + account_number};
        if (slot.ord.msg_type == TYPE_CANCEL || slot.ord.flags[FLAG_GATE_CANCEL]) begin
          verdict_due[cycle+STAGE_VERDICT][1] = -1;
        end
      end

      // Check the verdict of the record presented nine cycles ago
      #0;
      check_verdict();
      step();
    end
    $display("verdicts: %0d killed, %0d passed", verdicts_killed, verdicts_passed);
    if (verdicts_killed < 100 || verdicts_passed < 100) begin
      $display("ERROR verdicts not covered both ways");
      errors++;
    end
  endtask

  task automatic check_verdict();
    bit expect_killed;
    if (!verdict_due.exists(cycle)) begin
      if (verdict.reason !== {4{REASON_NONE}}) begin
        $display("ERROR cycle %0d: kill verdict without a record", cycle);
        errors++;
      end
      return;
    end
    expect_killed = 0;
    if (verdict_due[cycle][1] >= 0) begin
      automatic int completion = verdict_due[cycle][0];
      automatic int session = verdict_due[cycle][1] / 1000;
      automatic int account_number = verdict_due[cycle][1] % 1000;
      automatic int seen = completion - (KILL_DELAY - 1);
      if (global_history.exists(seen) && global_history[seen]) expect_killed = 1;
      if (session_history.exists(seen) && session_history[seen][session]) expect_killed = 1;
      begin
        automatic bit account_killed = 0;
        foreach (account_events[index]) begin
          if (account_events[index][0] <= seen && account_events[index][1] == account_number) begin
            account_killed = account_events[index][2] != 0;
          end
        end
        if (account_killed) expect_killed = 1;
      end
    end
    if (verdict.reason !== {4{expect_killed ? REASON_KILLED : REASON_NONE}}) begin
      $display("ERROR cycle %0d: kill verdict %0d for the record completed at %0d, model %0d",
               cycle, verdict.reason[0], verdict_due[cycle][0], expect_killed);
      errors++;
    end
    if (expect_killed) verdicts_killed++;
    else verdicts_passed++;
    verdict_due.delete(cycle);
  endtask

  // Reset in mid-sweep, then use the unit in the first cycle after initialization
  task automatic run_reset();
    int handle;
    drop_percent = 0;
    for (int index = 0; index < 300; index++) begin
      idle_inputs();
      cycle_body();
      new_order(index % NUM_SESSIONS, 5, index * 13 % NUM_HANDLES);
      step();
    end
    settle();
    idle_inputs();
    global_killed = 1'b1;
    step();
    while (cancels < 20) begin
      idle_inputs();
      cycle_body();
      take_offers();
      step();
    end
    $display("cycle %0d: reset with the sweep running (%0b) and %0d gate cancels taken", cycle,
             u_kill.sweep_running, cancels);
    reset_all();
    wait_init();

    // First cycle after initialization: accept an order and check that nothing is offered
    handle = NUM_HANDLES / 2 + 17;
    idle_inputs();
    new_order(2, 9, handle);
    if (gate_cancel.offer_valid != '0 || busy || waiting != '0 || done) begin
      $display("ERROR after reset: offers %b busy %b waiting %b done %b", gate_cancel.offer_valid,
               busy, waiting, done);
      errors++;
    end
    step();
    for (int settle = 0; settle < STAGE_LEDGER + 4; settle++) begin
      idle_inputs();
      cycle_body();
      if (gate_cancel.offer_valid != '0) begin
        $display("ERROR cycle %0d: gate cancel offered after reset", cycle);
        errors++;
      end
      step();
    end
    expect_target(1, 0, -1);
    idle_inputs();
    global_killed = 1'b1;
    step();
    drain("kill after reset", 5000);
    compare_offers("after reset");
  endtask

  // Falling links with cancel on disconnect on and off
  task automatic run_disconnect();
    link_up = '1;
    cancel_on_disconnect = 4'b0101;
    idle_inputs();
    step();
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      idle_inputs();
      link_up[s] = 1'b0;
      #0;
      if (disconnect !== (cancel_on_disconnect & (4'b1 << s))) begin
        $display("ERROR session %0d: disconnect %b when its link fell", s, disconnect);
        errors++;
      end
      step();
      if (disconnect !== '0) begin
        $display("ERROR session %0d: disconnect %b in the cycle after", s, disconnect);
        errors++;
      end
      step();
    end
  endtask

  // Kill an account, then kill another account and a session while its sweep runs. The
  // second sweep follows the first, so each session's offers are the first kill's orders in
  // handle order and then the second kill's, overlap included.
  task automatic run_overlap();
    bit first_over;
    drop_percent = 0;

    // Place orders of accounts 1 and 2 on every session
    for (int index = 0; index < 400; index++) begin
      automatic int handle = pick_handle(0, NUM_HANDLES - 1);
      idle_inputs();
      cycle_body();
      if (handle >= 0) new_order(index % NUM_SESSIONS, (index % 3 == 0) ? 2 : 1, handle);
      step();
    end
    settle();
    $display("cycle %0d: %0d live orders", cycle, live.size());

    // Kill account 1
    expect_target(0, 0, 1);
    idle_inputs();
    account_command = 1'b1;
    account_kill = 1'b1;
    account = ACCOUNT_W'(1);
    step();
    account_command = 1'b0;
    while (cancels < 20) begin
      idle_inputs();
      cycle_body();
      take_offers();
      check_status();
      step();
    end
    if (!u_kill.sweep_running || account_waiting) begin
      $display("ERROR cycle %0d: sweep running %b, account waiting %b before the second kill",
               cycle, u_kill.sweep_running, account_waiting);
      errors++;
    end

    // Kill account 2 and the last session in one cycle
    $display("cycle %0d: second kill after %0d gate cancels", cycle, cancels);
    expect_target(0, 1 << (NUM_SESSIONS - 1), 2);
    idle_inputs();
    cycle_body();
    take_offers();
    check_status();
    session_killed[NUM_SESSIONS-1] = 1'b1;
    account_command = 1'b1;
    account_kill = 1'b1;
    account = ACCOUNT_W'(2);
    step();
    account_command = 1'b0;

    // The account target waits until the first sweep ends
    first_over = 0;
    while (!first_over) begin
      idle_inputs();
      cycle_body();
      take_offers();
      check_status();
      #0;
      if (!u_kill.sweep_running) begin
        first_over = 1;
        $display("cycle %0d: first sweep over", cycle);
      end else if (accounts_waiting != 4'd1 || account_waiting || !busy) begin
        $display("ERROR cycle %0d: %0d account kills waiting, full %b, busy %b during the first sweep",
                 cycle, accounts_waiting, account_waiting, busy);
        errors++;
      end
      step();
    end
    drain("two kills", 40_000);
    if (account_waiting) begin
      $display("ERROR account still waiting after both sweeps");
      errors++;
    end
    settle();
    compare_offers("two kills");
    if (done_events != 1) begin
      $display("ERROR %0d done events for two kills that overlapped", done_events);
      errors++;
    end
  endtask

  // Check that a session stays held from its first match until its last gate cancel returns
  task automatic check_hold(bit seen[NUM_SESSIONS], int held_sessions, int owed[NUM_SESSIONS]);
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (!held_sessions[s] && waiting[s]) begin
        $display("ERROR cycle %0d: session %0d is held but not targeted", cycle, s);
        errors++;
      end
      if (seen[s] && returned[s] < owed[s] && !waiting[s]) begin
        $display("ERROR cycle %0d: session %0d released with %0d of %0d gate cancels returned",
                 cycle, s, returned[s], owed[s]);
        errors++;
      end
    end
  endtask

  // Kill sessions 0 and 1, with session 0's matches in the first row outnumbering its buffer and
  // credits, so that its gate cancels still wait when the sweep ends and its buffer can run
  // empty before its matches in the last row. Then kill session 0 again after a release while
  // the first kill's gate cancels still wait.
  task automatic run_hold();
    bit seen[NUM_SESSIONS];
    int owed[NUM_SESSIONS];
    int first_count;
    drop_percent = 0;
    return_delay = 40;

    // Place orders at both ends of session 0's range and a block of session 1
    for (int index = 0; index < 110; index++) begin
      automatic int handle;
      automatic int session;
      if (index < 40) begin
        handle  = pick_handle(0, STEP_HANDLES - 1);
        session = 0;
      end else if (index < 44) begin
        handle  = pick_handle(NUM_HANDLES - STEP_HANDLES, NUM_HANDLES - 1);
        session = 0;
      end else if (index < 64) begin
        handle  = pick_handle(STEP_HANDLES, 3 * STEP_HANDLES - 1);
        session = 1;
      end else begin
        handle  = pick_handle(0, NUM_HANDLES - 1);
        session = 2;
      end
      idle_inputs();
      cycle_body();
      if (handle >= 0) new_order(session, index % 5, handle);
      step();
    end
    settle();
    $display("cycle %0d: %0d live orders", cycle, live.size());

    // Kill sessions 0 and 1
    expect_target(0, 3, -1);
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      seen[s] = 0;
      owed[s] = expected[s].size();
      returned[s] = 0;
    end
    idle_inputs();
    session_killed[1:0] = 2'b11;
    step();
    while (busy) begin
      check_hold(seen, 3, owed);
      for (int s = 0; s < NUM_SESSIONS; s++) seen[s] |= waiting[s];
      idle_inputs();
      cycle_body();
      take_offers();
      check_status();
      step();
    end
    $display("cycle %0d: first sweep over, session 0 has %0d of %0d gate cancels back", cycle,
             returned[0], owed[0]);
    if (returned[0] >= owed[0]) begin
      $display("ERROR session 0 has no gate cancel left for the second kill to follow");
      errors++;
    end

    // Release session 0 and kill it again while its gate cancels still wait
    first_count = expected[0].size();
    idle_inputs();
    cycle_body();
    take_offers();
    check_status();
    session_killed[0] = 1'b0;
    step();
    idle_inputs();
    cycle_body();
    take_offers();
    check_status();
    expect_target(0, 1, -1);
    owed[0] += expected[0].size() - first_count;
    session_killed[0] = 1'b1;
    step();
    $display("cycle %0d: second kill of session 0 expects %0d more gate cancels", cycle,
             expected[0].size() - first_count);

    // Drain both kills with the hold checked every cycle
    while (busy || waiting != '0 || in_flight.size() != 0) begin
      check_hold(seen, 3, owed);
      for (int s = 0; s < NUM_SESSIONS; s++) seen[s] |= waiting[s];
      idle_inputs();
      cycle_body();
      take_offers();
      check_status();
      step();
      if (cycle > 200_000) begin
        $display("ERROR kill not finished by cycle %0d", cycle);
        errors++;
        break;
      end
    end
    idle_inputs();
    if (done_event) done_events++;
    step();
    if (!done || done_events != 1) begin
      $display("ERROR done %b after %0d done events for two kills that overlapped", done,
               done_events);
      errors++;
    end
    for (int s = 0; s < 2; s++) begin
      if (!seen[s]) begin
        $display("ERROR session %0d was never held", s);
        errors++;
      end
    end
    settle();
    compare_offers("two kills of session 0");
  endtask

  // Kill every session, drain, and check that the n-th gate cancel of session s starts by
  // Tk + 320 + n * gap(s)
  task automatic kill_all_and_check(string what, int limit);
    int kill_cycle;
    int counts[NUM_SESSIONS];

    expect_target(1, 0, -1);
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      counts[s] = expected[s].size();
      starts[s].delete();
    end
    idle_inputs();
    kill_cycle = cycle;
    kill_global();
    step();
    drain(what, limit);

    for (int s = 0; s < NUM_SESSIONS; s++) begin
      automatic int gap = pace_gap + s * pace_step;
      automatic int worst = -1_000_000;
      automatic int worst_index = 0;
      if (starts[s].size() != counts[s]) begin
        $display("ERROR session %0d: %0d gate cancels started, model %0d", s, starts[s].size(),
                 counts[s]);
        errors++;
      end
      foreach (starts[s][index]) begin
        automatic int late = starts[s][index] - (kill_cycle + 320 + (index + 1) * gap);
        if (late > worst) begin
          worst = late;
          worst_index = index + 1;
        end
        if (late > 0) begin
          $display("ERROR session %0d: gate cancel %0d starts at Tk+%0d, bound Tk+%0d", s,
                   index + 1, starts[s][index] - kill_cycle, 320 + (index + 1) * gap);
          errors++;
        end
      end
      if (starts[s].size() != 0) begin
        $display("session %0d: %0d gate cancels at gap %0d, first at Tk+%0d, closest to the bound is %0d at %0d cycles from it",
                 s, starts[s].size(), gap, starts[s][0] - kill_cycle, worst_index, worst);
      end
    end
    compare_offers(what);
  endtask

  // One session with hundreds of matches in one block and the others with a few, some of them
  // in the same block. Egress is paced at pace_gap, and the n-th gate cancel of every session
  // must start by Tk + 320 + n * pace_gap.
  task automatic run_cross();
    drop_percent = 0;
    return_delay = 8;
    pace_gap = 6;

    // Place the orders
    for (int index = 0; index < 340; index++) begin
      automatic int handle;
      automatic int session;
      if (index < 300) begin
        handle  = pick_handle(2 * STEP_HANDLES, 3 * STEP_HANDLES - 1);
        session = 0;
      end else if (index < 310) begin
        handle  = pick_handle(2 * STEP_HANDLES, 3 * STEP_HANDLES - 1);
        session = 1 + index % (NUM_SESSIONS - 1);
      end else if (index < 330) begin
        handle  = pick_handle(3 * STEP_HANDLES, NUM_HANDLES - 1);
        session = 1 + index % (NUM_SESSIONS - 1);
      end else begin
        handle  = pick_handle(NUM_HANDLES - STEP_HANDLES, NUM_HANDLES - 1);
        session = 1 + index % (NUM_SESSIONS - 1);
      end
      idle_inputs();
      cycle_body();
      if (handle >= 0) new_order(session, index % 7, handle);
      step();
    end
    settle();
    $display("cycle %0d: %0d live orders", cycle, live.size());

    kill_all_and_check("cross-session global kill", 20_000);
  endtask

  // Nine account kills written back to back, the ninth once the first sweep has started. At most
  // eight wait, each counts from its command until its sweep starts, and the sweeps run one after
  // another in the order written, so each session sees every account's orders in turn.
  task automatic run_accounts();
    int accounts[9];
    int commands[$];
    int pops[$];
    int previous;
    int written;
    bit previous_full;
    bit saw_full;
    drop_percent = 0;
    for (int index = 0; index < 9; index++) accounts[index] = 10 + index;

    // Place orders of the nine accounts on every session
    for (int index = 0; index < 270; index++) begin
      automatic int handle = pick_handle(0, NUM_HANDLES - 1);
      idle_inputs();
      cycle_body();
      if (handle >= 0) new_order(index % NUM_SESSIONS, accounts[index%9], handle);
      step();
    end
    settle();
    $display("cycle %0d: %0d live orders", cycle, live.size());

    previous = 0;
    previous_full = 0;
    saw_full = 0;
    written = 0;
    while (written < 9 || busy || waiting != '0 || in_flight.size() != 0) begin
      automatic bit command = 0;
      idle_inputs();
      cycle_body();
      take_offers();
      check_status();
      account_command = 1'b0;

      // The register refuses a kill written while eight wait
      if (written < 9 && !previous_full) begin
        expect_target(0, 0, accounts[written]);
        account_command = 1'b1;
        account_kill = 1'b1;
        account = ACCOUNT_W'(accounts[written]);
        commands.push_back(cycle);
        written++;
        command = 1;
      end
      #0;

      // Check the count against the commands and the sweep starts it implies
      if (int'(accounts_waiting) == previous + int'(command) - 1) begin
        automatic int start = cycle - 1;
        foreach (commands[index]) begin
          if (commands[index] <= start && start < commands[index] + KILL_SWEEP_START - 1) begin
            $display("ERROR cycle %0d: a sweep started %0d cycles after an account command",
                     cycle, start - commands[index]);
            errors++;
          end
        end
        if (pops.size() != 0 && start - pops[$] < ROWS) begin
          $display("ERROR cycle %0d: sweeps started %0d cycles apart", cycle, start - pops[$]);
          errors++;
        end
        pops.push_back(start);
      end else if (int'(accounts_waiting) != previous + int'(command)) begin
        $display("ERROR cycle %0d: %0d account kills waiting after %0d and a command %b", cycle,
                 accounts_waiting, previous, command);
        errors++;
      end
      if (account_waiting != (accounts_waiting == 4'd8) || accounts_waiting > 4'd8) begin
        $display("ERROR cycle %0d: %0d account kills waiting, full %b", cycle, accounts_waiting,
                 account_waiting);
        errors++;
      end
      if (account_waiting) saw_full = 1;
      previous = int'(accounts_waiting);
      previous_full = account_waiting;
      step();
      if (cycle > 400_000) begin
        $display("ERROR account kills not finished by cycle %0d", cycle);
        errors++;
        break;
      end
    end
    idle_inputs();
    step();
    $display("cycle %0d: %0d account kills written, %0d sweeps started, eight waiting seen %b",
             cycle, written, pops.size(), saw_full);
    if (!saw_full || pops.size() != 9 || accounts_waiting != 0 || !done) begin
      $display("ERROR expected eight waiting at once and nine sweeps");
      errors++;
    end
    compare_offers("nine account kills");
  endtask

  // Refusing reports of orders that stay live, with kills and releases changing around them. A
  // report that a kill governs gets one gate cancel of its session, ahead of sweep gate
  // cancels, and a session's queue holds its s_exe once it has four waiting.
  task automatic run_recancel();
    tap_t taps[int];
    bit hold_history[int][NUM_SESSIONS];
    int queued[NUM_SESSIONS];
    int last_completion[NUM_SESSIONS];
    int next_handle;
    int governed;
    int passed;
    drop_percent = 10;
    return_delay = 60;
    next_handle = NUM_HANDLES / 2;
    governed = 0;
    passed = 0;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      queued[s] = 0;
      last_completion[s] = -100;
    end

    for (int step_index = 0; step_index < 30_000; step_index++) begin
      automatic int session = cycle % NUM_SESSIONS;
      idle_inputs();
      account_command = 1'b0;

      // Check the queues, the holds and the offers against the count of each session
      #0;
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        automatic int outstanding = 0;
        foreach (in_flight[index]) if (in_flight[index].session == s) outstanding++;
        hold_history[cycle][s] = report_hold[s];
        if (report_hold[s] != (queued[s] >= 4)) begin
          $display("ERROR cycle %0d: session %0d report hold %b with %0d queued", cycle, s,
                   report_hold[s], queued[s]);
          errors++;
        end
        if (queued[s] != 0 && (!waiting[s] || !order_hold[s])) begin
          $display("ERROR cycle %0d: session %0d has %0d queued but waiting %b hold %b", cycle, s,
                   queued[s], waiting[s], order_hold[s]);
          errors++;
        end
        if (queued[s] != 0 && outstanding < CREDITS && !gate_cancel.offer_valid[s]) begin
          $display("ERROR cycle %0d: session %0d has %0d queued and credit but offers nothing",
                   cycle, s, queued[s]);
          errors++;
        end
      end
      cycle_body();
      if (gate_cancel.offer_valid[session] && !slot.ord_valid) queued[session]--;
      take_offers();

      // Change the kill registers now and then
      if (chance(2) != 0) global_killed = chance(20) != 0;
      if (chance(2) != 0) session_killed = NUM_SESSIONS'($urandom());
      if (chance(3) != 0 && !account_waiting) begin
        account_command = 1'b1;
        account_kill = chance(50) != 0;
        account = ACCOUNT_W'($urandom_range(3));
        account_events.push_back('{cycle, int'(account), int'(account_kill)});
      end
      global_history[cycle] = global_killed;
      session_history[cycle] = int'(session_killed);

      // Present a report of this slot's session that completed one to four cycles ago, when its
      // stream was not held then and the framer spacing allows it
      if (chance(40) != 0) begin
        automatic int completion = cycle - $urandom_range(4, 1);
        if (completion >= last_completion[session] + 6 && hold_history.exists(completion)
            && !hold_history[completion][session]) begin
          automatic tap_t tap;
          automatic int kind = $urandom_range(9);
          tap.valid = chance(80) != 0;
          tap.session = session;
          tap.account = (chance(70) != 0) ? $urandom_range(3) : $urandom_range(NUM_ACCOUNTS - 1);
          tap.handle = next_handle;
          tap.generation = $urandom_range(255);
          tap.completion = completion;
          tap.refusal = kind < 8;
          tap.cancel = kind < 4;
          next_handle = (next_handle + 1 < NUM_HANDLES) ? next_handle + 1 : NUM_HANDLES / 2;
          last_completion[session] = completion;
          slot.slot_valid = 1'b1;
          slot.exe_valid = 1'b1;
          slot.session = SESSION_W'(session);
          slot.exe = '0;
          slot.exe.msg_type = (kind < 4) ? EXEC_CANCEL_REJECTED
              : (kind < 8) ? EXEC_REPLACE_REJECTED : EXEC_FILL;
          slot.exe.account = ACCOUNT_FIELD_W'(tap.account);
          slot.exe_launch = STAMP_W'(completion + DECISION_LATENCY);
          taps[cycle+STAGE_LEDGER+1] = tap;
        end
      end

      // Drive the order table's refusal one cycle after L and model the kill that governs it
      if (taps.exists(cycle)) begin
        automatic tap_t tap = taps[cycle];
        automatic int seen = tap.completion - (KILL_DELAY - 1);
        automatic bit killed = 0;
        if (global_history.exists(seen) && global_history[seen]) killed = 1;
        if (session_history.exists(seen) && session_history[seen][tap.session]) killed = 1;
        begin
          automatic bit account_killed = 0;
          foreach (account_events[index]) begin
            if (account_events[index][0] <= seen && account_events[index][1] == tap.account) begin
              account_killed = account_events[index][2] != 0;
            end
          end
          if (account_killed) killed = 1;
        end
        recancel.valid = tap.valid && tap.refusal;
        recancel.cancel = tap.cancel;
        recancel.session = SESSION_W'(tap.session);
        recancel.account = ACCOUNT_FIELD_W'(tap.account);
        recancel.handle = HANDLE_W'(tap.handle);
        recancel.generation = GEN_W'(tap.generation);
        recancel.launch = STAMP_W'(tap.completion + DECISION_LATENCY);
        if (tap.valid && tap.refusal && killed) begin
          expected[tap.session].push_back(tap.handle);
          live[tap.handle] = '{session: tap.session, account: tap.account,
                               generation: tap.generation};
          queued[tap.session]++;
          governed++;
        end else if (tap.valid && tap.refusal) begin
          passed++;
        end
        taps.delete(cycle);
      end
      step();
    end

    // Let the queues empty
    while (busy || waiting != '0 || in_flight.size() != 0) begin
      automatic int session = cycle % NUM_SESSIONS;
      idle_inputs();
      cycle_body();
      if (gate_cancel.offer_valid[session]) queued[session]--;
      take_offers();
      step();
      if (cycle > 200_000) begin
        $display("ERROR queues not empty by cycle %0d", cycle);
        errors++;
        break;
      end
    end
    $display("refused cancels: %0d under a kill, %0d with no kill in force", governed, passed);
    if (governed < 100 || passed < 100) begin
      $display("ERROR refused cancels not covered both ways");
      errors++;
    end
    compare_offers("refused cancels");
  endtask

  // Orders of four sessions spread over every block, a few rows dense, and egress paced at 6, 9,
  // 12 and 15 cycles. The n-th gate cancel of session s must start by Tk + 320 + n * gap(s),
  // and each session's sweep must read its last block within the bound of the specification.
  task automatic run_spread();
    drop_percent = 0;
    return_delay = 8;
    pace_gap = 6;
    pace_step = 3;
    for (int round = 0; round < 3; round++) begin
      for (int index = 0; index < 640; index++) begin
        automatic int handle;
        if (index % 5 == 0) begin
          automatic int block = $urandom_range(ROWS - 1);
          handle = pick_handle(block * STEP_HANDLES, block * STEP_HANDLES + 63);
        end else begin
          handle = pick_handle(0, NUM_HANDLES - 1);
        end
        idle_inputs();
        cycle_body();
        if (handle >= 0) new_order($urandom_range(NUM_SESSIONS - 1), index % 16, handle);
        step();
      end
      settle();
      $display("cycle %0d: round %0d, %0d live orders", cycle, round, live.size());

      kill_all_and_check($sformatf("round %0d global kill", round), 40_000);

      // Release and end every order before the next round
      idle_inputs();
      global_killed = 1'b0;
      step();
      begin
        automatic int handles[$];
        foreach (live[handle]) handles.push_back(handle);
        foreach (handles[index]) begin
          idle_inputs();
          cycle_body();
          freeing[cycle+1] = handles[index];
          step();
        end
      end
      settle();
    end
  endtask

  // Present an accepted client cancel of a live order at its slot; L sets its cancel pending
  task automatic cancel_order(int handle);
    pending_t item;
    slot.slot_valid = 1'b1;
    slot.ord_valid = 1'b1;
    slot.session = SESSION_W'(live[handle].session);
    slot.ord = '0;
    slot.ord.msg_type = TYPE_CANCEL;
    slot.ord.session = SESSION_FIELD_W'(live[handle].session);
    slot.ord.account = ACCOUNT_FIELD_W'(live[handle].account);
    slot.ord_launch = STAMP_W'(cycle - 1 + DECISION_LATENCY);
    item.valid = 1;
    item.accept = 1;
    item.cancel = 1;
    item.session = live[handle].session;
    item.account = live[handle].account;
    item.handle = handle;
    item.generation = live[handle].generation;
    at_ledger[cycle+STAGE_LEDGER] = item;
  endtask

  // Orders with a client cancel pending get no gate cancel, and an order whose cancel the venue
  // refused gets one again. Some orders also end, and their handles take new orders, so that a
  // new order never inherits the cancel state of the old one.
  task automatic run_pending();
    bit pending[int];
    int handles[$];
    int refusals[int];
    drop_percent = 0;
    return_delay = 12;
    for (int round = 0; round < 4; round++) begin
      pending.delete();
      refusals.delete();

      // Fill the summary, then cancel about half of the orders
      for (int index = 0; index < 600; index++) begin
        automatic int handle = pick_handle(0, NUM_HANDLES - 1);
        idle_inputs();
        cycle_body();
        if (handle >= 0 && index % 2 == 0) new_order($urandom_range(NUM_SESSIONS - 1), index % 8, handle);
        step();
      end
      settle();
      handles.delete();
      foreach (live[handle]) handles.push_back(handle);
      foreach (handles[index]) begin
        idle_inputs();
        cycle_body();
        if (chance(50) != 0) begin
          cancel_order(handles[index]);
          pending[handles[index]] = 1;
        end
        step();
      end
      settle();

      // Refuse some of the cancels one cycle after their L, end some orders of both kinds, and
      // give a few of the ended handles to new orders
      foreach (pending[handle]) begin
        idle_inputs();
        cycle_body();
        if (chance(40) != 0) begin
          recancel.valid = 1'b1;
          recancel.cancel = 1'b1;
          recancel.session = SESSION_W'(live[handle].session);
          recancel.account = ACCOUNT_FIELD_W'(live[handle].account);
          recancel.handle = HANDLE_W'(handle);
          recancel.generation = GEN_W'(live[handle].generation);
          refusals[handle] = 1;
        end else if (chance(20) != 0 && !freeing.exists(cycle + 1)) begin
          freeing[cycle+1] = handle;
        end
        step();

        // Keep an end and a refusal a cycle apart, as one slot's report is either a refusal or
        // an end
        repeat (2) begin
          idle_inputs();
          cycle_body();
          step();
        end
      end
      foreach (refusals[handle]) pending.delete(handle);
      for (int settle = 0; settle < 4; settle++) begin
        idle_inputs();
        cycle_body();
        step();
      end
      handles.delete();
      foreach (live[handle]) handles.push_back(handle);
      foreach (handles[index]) begin
        idle_inputs();
        cycle_body();
        if (!pending.exists(handles[index]) && chance(10) != 0 && !freeing.exists(cycle + 1))
          freeing[cycle+1] = handles[index];
        step();
      end
      settle();
      foreach (pending[handle]) if (!live.exists(handle)) pending.delete(handle);
      for (int index = 0; index < 40; index++) begin
        automatic int handle = pick_handle(0, NUM_HANDLES - 1);
        idle_inputs();
        cycle_body();
        if (handle >= 0) new_order($urandom_range(NUM_SESSIONS - 1), index % 8, handle);
        step();
      end
      settle();

      // Kill everything and expect gate cancels for the live orders with no cancel pending
      handles.delete();
      foreach (live[handle]) if (!pending.exists(handle)) handles.push_back(handle);
      handles.sort();
      foreach (handles[index]) expected[live[handles[index]].session].push_back(handles[index]);
      $display("cycle %0d: round %0d, %0d live orders, %0d with a cancel pending, %0d refused",
               cycle, round, live.size(), pending.size(), refusals.size());
      if (pending.size() == 0 || refusals.size() == 0) begin
        $display("ERROR round %0d: no pending or refused cancel to test", round);
        errors++;
      end
      idle_inputs();
      kill_global();
      step();
      drain($sformatf("round %0d kill", round), 40_000);
      compare_offers($sformatf("round %0d", round));

      // Release and end every order before the next round
      idle_inputs();
      global_killed = 1'b0;
      step();
      handles.delete();
      foreach (live[handle]) handles.push_back(handle);
      foreach (handles[index]) begin
        idle_inputs();
        cycle_body();
        freeing[cycle+1] = handles[index];
        step();
      end
      settle();
    end
  endtask

  // A venue that refuses without end while a sweep runs on the same session. Refused cancels
  // keep the session's queue full, and the sweep must still take a slot after every eight of
  // them, so every sweep gate cancel is offered in handle order and the kill ends.
  task automatic run_refusals();
    tap_t taps[int];
    int sweep_expected[$];
    int sweep_offered[$];
    int resend_offered;
    int governed;
    int run;
    int worst_run;
    int next_handle;
    int last_completion;
    bit held_before;
    bit refusing;
    int start;
    int held_cycles;
    drop_percent = 0;
    return_delay = 60;
    held_cycles = 0;
    next_handle = NUM_HANDLES / 2;
    governed = 0;
    resend_offered = 0;
    run = 0;
    worst_run = 0;
    last_completion = -100;
    held_before = 1'b0;

    // Orders of session 0 in the lower half of the handles. Credits return slowly, so that
    // refusals arrive faster than slots are taken and the queue never empties.
    for (int index = 0; index < 400; index++) begin
      automatic int handle = pick_handle(0, NUM_HANDLES / 2 - 1);
      idle_inputs();
      cycle_body();
      if (handle >= 0 && index % 2 == 0) new_order(0, index % 8, handle);
      step();
    end
    settle();
    expect_target(1, 0, -1);
    sweep_expected = expected[0];
    expected[0].delete();
    $display("cycle %0d: %0d live orders on session 0", cycle, sweep_expected.size());

    idle_inputs();
    kill_global();
    step();
    start = cycle;
    refusing = 1'b1;
    while (busy || waiting != '0 || in_flight.size() != 0 || taps.size() != 0) begin
      automatic int session = cycle % NUM_SESSIONS;
      automatic int offers_before = offered[0].size();
      automatic bit match_waiting;
      automatic bit took_resend = 1'b0;
      idle_inputs();
      cycle_body();
      #0;
      match_waiting = u_kill.match_valid[0];
      take_offers();

      // Count refused cancels taken in a row while a sweep match waits
      if (offered[0].size() > offers_before) begin
        automatic int handle = offered[0][offered[0].size()-1];
        if (handle >= NUM_HANDLES / 2) begin
          resend_offered++;
          took_resend = 1'b1;
          if (match_waiting) run++;
          if (run > worst_run) worst_run = run;
          if (run > 8) begin
            $display("ERROR cycle %0d: %0d refused cancels in a row ahead of a sweep match", cycle,
                     run);
            errors++;
          end
        end else begin
          sweep_offered.push_back(handle);
          run = 0;
        end
      end

      // Drive the refusal one cycle after its L
      if (taps.exists(cycle)) begin
        automatic tap_t tap = taps[cycle];
        recancel.valid = 1'b1;
        recancel.cancel = 1'b1;
        recancel.session = '0;
        recancel.account = '0;
        recancel.handle = HANDLE_W'(tap.handle);
        recancel.generation = GEN_W'(tap.generation);
        recancel.launch = STAMP_W'(tap.completion + DECISION_LATENCY);
        live[tap.handle] = '{session: 0, account: 0, generation: tap.generation};
        governed++;
        taps.delete(cycle);
      end

      // Check the s_exe hold, which counts a refusal as waiting from the cycle after its L up to
      // the cycle of its slot. The hold is combinational on the refusal driven above, so give it
      // time to settle.
      #1;
      if (report_hold[0] != (governed - resend_offered + int'(took_resend) >= 4)) begin
        $display("ERROR cycle %0d: report hold %b with %0d gate cancels after refused cancels waiting",
                 cycle, report_hold[0], governed - resend_offered + int'(took_resend));
        errors++;
      end
      if (governed - resend_offered + int'(took_resend) >= 4) held_cycles++;

      // Refuse on every report slot of session 0 that the framer spacing and s_exe allow, until
      // the sweep has offered every order
      if (sweep_offered.size() == sweep_expected.size()) refusing = 1'b0;
      if (refusing && session == 0 && cycle >= start + 10 && !report_hold[0] && !held_before
          && cycle - 1 >= last_completion + 6) begin
        automatic tap_t tap;
        tap.valid = 1;
        tap.session = 0;
        tap.account = 0;
        tap.handle = next_handle;
        tap.generation = $urandom_range(255);
        tap.completion = cycle - 1;
        tap.refusal = 1;
        tap.cancel = 1;
        next_handle = (next_handle + 1 < NUM_HANDLES) ? next_handle + 1 : NUM_HANDLES / 2;
        last_completion = cycle - 1;
        slot.slot_valid = 1'b1;
        slot.exe_valid = 1'b1;
        slot.session = '0;
        slot.exe = '0;
        slot.exe.msg_type = EXEC_CANCEL_REJECTED;
        slot.exe.account = '0;
        slot.exe_launch = STAMP_W'(tap.completion + DECISION_LATENCY);
        taps[cycle+STAGE_LEDGER+1] = tap;
      end
      held_before = report_hold[0];

      check_status();
      step();
      if (cycle - start > 60_000) begin
        $display("ERROR kill not finished after 60000 cycles");
        errors++;
        break;
      end
    end
    offered[0].delete();
    $display("cycle %0d: %0d sweep gate cancels, %0d refused cancels under the kill, %0d sent again, at most %0d in a row ahead of a waiting match",
             cycle, sweep_offered.size(), governed, resend_offered, worst_run);
    $display("s_exe held in %0d cycles with four or more waiting", held_cycles);
    if (held_cycles == 0) begin
      $display("ERROR four gate cancels after refused cancels never waited at once");
      errors++;
    end
    if (sweep_offered != sweep_expected) begin
      $display("ERROR sweep offered %0d gate cancels, model %0d, or in another order",
               sweep_offered.size(), sweep_expected.size());
      errors++;
    end
    if (resend_offered != governed) begin
      $display("ERROR %0d refused cancels under the kill but %0d gate cancels sent again", governed,
               resend_offered);
      errors++;
    end
    if (worst_run != 8) begin
      $display("ERROR the refused cancels never took eight slots in a row ahead of a match");
      errors++;
    end
  endtask

  // Change one order of session 0 in block b a few cycles around the sweep's read of the block,
  // with no match of any session below b, so that the read comes at Tk+23+b and sees a cancel,
  // an end or a refusal whose L is r-2 or earlier
  task automatic run_reads();
    int blocks[4];
    int trials;
    blocks = '{0, 1, ROWS / 2 - 1, ROWS - 1};
    drop_percent = 0;
    return_delay = 12;
    trials = 0;
    for (int kind = 0; kind < 3; kind++) begin
      foreach (blocks[block_index]) begin
        for (int delta = -3; delta <= 0; delta++) begin
          automatic int block = blocks[block_index];
          automatic int target = block * STEP_HANDLES + $urandom_range(STEP_HANDLES / 4);
          automatic int others = 0;
          automatic int target_offers = 0;
          automatic int other_offers = 0;
          automatic int expected_target;
          automatic int start;
          automatic int kill_cycle;
          automatic int read;
          automatic int ledger;
          automatic int seen_read = -1;
          automatic bit rose = 0;
          automatic string what = $sformatf("%s at L=r%0d in block %0d",
              kind == 0 ? "cancel" : kind == 1 ? "end" : "refusal", delta, block);

          // Place the order, session 0's lowest in its block, and others on later handles
          idle_inputs();
          cycle_body();
          new_order(0, 1, target);
          step();
          for (int index = 0; index < 24; index++) begin
            automatic int session = index % NUM_SESSIONS;
            automatic int low = (session == 0) ? (block + 1) * STEP_HANDLES : target + 1;
            automatic int handle = (low < NUM_HANDLES) ? pick_handle(low, NUM_HANDLES - 1) : -1;
            idle_inputs();
            cycle_body();
            if (handle >= 0) begin
              new_order(session, 2, handle);
              others++;
            end
            step();
          end
          settle();

          // A refusal needs a cancel pending first
          if (kind == 2) begin
            idle_inputs();
            cycle_body();
            cancel_order(target);
            step();
            settle();
          end

          // Kill, and make the change at its L around the read of the block
          idle_inputs();
          kill_global();
          step();
          start = cycle;
          kill_cycle = start - 2;
          read = kill_cycle + KILL_SWEEP_START + block;
          ledger = read + delta;
          while (busy || waiting != '0 || in_flight.size() != 0 || cycle <= ledger + 1) begin
            automatic int offers_before = offered[0].size();
            idle_inputs();
            cycle_body();
            if (kind == 0 && cycle == ledger - STAGE_LEDGER) cancel_order(target);
            if (kind == 1 && cycle == ledger) begin
              free_valid = 1'b1;
              free_handle = HANDLE_W'(target);
            end
            if (kind == 2 && cycle == ledger - STAGE_LEDGER) begin
              slot.slot_valid = 1'b1;
              slot.exe_valid = 1'b1;
              slot.session = '0;
              slot.exe = '0;
              slot.exe.msg_type = EXEC_CANCEL_REJECTED;
              slot.exe.account = ACCOUNT_FIELD_W'(1);
              slot.exe_launch = STAMP_W'(ledger - STAGE_LEDGER - 1 + DECISION_LATENCY);
            end
            if (kind == 2 && cycle == ledger + 1) begin
              recancel.valid = 1'b1;
              recancel.cancel = 1'b1;
              recancel.session = '0;
              recancel.account = ACCOUNT_FIELD_W'(1);
              recancel.handle = HANDLE_W'(target);
              recancel.generation = GEN_W'(live[target].generation);
              recancel.launch = STAMP_W'(ledger - STAGE_LEDGER - 1 + DECISION_LATENCY);
            end
            take_offers();
            #0;
            if (u_kill.sweep_read[0] && int'(u_kill.sweep_row[0]) == block && seen_read < 0) seen_read = cycle;
            if (cycle == read + 2 && waiting[0] && kind != 2) begin
              $display("ERROR %s: session 0 waiting at r+2", what);
              errors++;
            end
            if (cycle == read + 3) rose = waiting[0];
            if (offered[0].size() > offers_before) begin
              if (offered[0][offers_before] == target) target_offers++;
              else other_offers++;
            end
            for (int s = 1; s < NUM_SESSIONS; s++) begin
              other_offers += offered[s].size();
              offered[s].delete();
            end
            step();
            if (cycle - start > 20_000) begin
              $display("ERROR %s: kill not finished", what);
              errors++;
              break;
            end
          end
          offered[0].delete();

          // A cancel or an end seen by the read leaves no match. A refusal governed by the kill
          // always gets a gate cancel of its own, and the sweep's as well when the read saw it.
          if (kind == 2) expected_target = (delta <= -2) ? 2 : 1;
          else expected_target = (delta <= -2) ? 0 : 1;
          $display("cycle %0d: %s, block read at Tk+%0d, %0d gate cancels for the order, %0d for %0d others",
                   cycle, what, seen_read - kill_cycle, target_offers, other_offers, others);
          if (seen_read != read) begin
            $display("ERROR %s: block read in cycle %0d, expected %0d", what, seen_read, read);
            errors++;
          end
          if (target_offers != expected_target) begin
            $display("ERROR %s: %0d gate cancels for the order, expected %0d", what,
                     target_offers, expected_target);
            errors++;
          end
          if (other_offers != others) begin
            $display("ERROR %s: %0d gate cancels for other orders, expected %0d", what,
                     other_offers, others);
            errors++;
          end
          if (kind != 2 && rose != (expected_target != 0)) begin
            $display("ERROR %s: session 0 waiting at r+3 reads %0d", what, rose);
            errors++;
          end
          trials++;

          // Release and end every order
          idle_inputs();
          global_killed = 1'b0;
          if (kind == 1) live.delete(target);
          step();
          begin
            automatic int handles[$];
            foreach (live[handle]) handles.push_back(handle);
            foreach (handles[index]) begin
              idle_inputs();
              cycle_body();
              freeing[cycle+1] = handles[index];
              step();
            end
          end
          settle();
        end
      end
    end
    $display("%0d trials", trials);
  endtask

endmodule
