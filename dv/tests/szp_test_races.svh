// Gate cancels racing client records and execution reports

// Kill tests that place every gate cancel in the slot named by its audit record
virtual class szp_test_race_base extends szp_test_kill_base;
  // Records wait this long past their slot, so that a gate cancel seen on m_ord can still be put
  // back in its own slot, about 30 cycles before its first beat
  localparam int PLACE_HOLD = 64;

  bit used_sequence[longint];
  longint gate_slot[int];
  bit placed[int];
  int gate_cancels_placed;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task race_setup();
    kill_setup();
    env.board.hold = PLACE_HOLD;
    fork
      place_gate_cancels();
    join_none
  endtask

  task place_gate_cancels();
    forever begin
      szp_gate_cancel_txn found[$];
      @(posedge env.misc.clk);
      if (env.misc.rst) continue;
      foreach (env.board.serial[position]) begin
        szp_gate_cancel_txn txn;
        if ($cast(txn, env.board.serial[position]) && !placed.exists(txn.id)) found.push_back(txn);
      end
      foreach (found[k]) place_one(found[k]);
    end
  endtask

  // Earliest audit record of a gate cancel for this handle and generation not yet taken
  function bit audited(int session, order_rec_t out, output audit_rec_t found);
    audit_rec_t records[$];
    foreach (env.board.audit.gate_seen[session][k]) records.push_back(env.board.audit.gate_seen[session][k]);
    foreach (env.board.audit.seen[k]) records.push_back(env.board.audit.seen[k]);
    foreach (env.board.audit.beats[k]) begin
      records.push_back(audit_rec_t'(env.board.audit.beats[k].data[AUDIT_RECORD_W-1:0]));
      if (env.board.audit.beats[k].keep[AUDIT_BEAT_W/8-1])
        records.push_back(audit_rec_t'(env.board.audit.beats[k].data[AUDIT_BEAT_W-1-:AUDIT_RECORD_W]));
    end
    foreach (records[k]) begin
      audit_rec_t rec = records[k];
      if (rec.kind == AUDIT_GATE_CANCEL && rec.handle == out.handle &&
          rec.generation == out.generation && !used_sequence.exists(longint'(rec.audit_sequence))) begin
        found = rec;
        used_sequence[longint'(rec.audit_sequence)] = 1;
        return 1;
      end
    end
    return 0;
  endfunction

  // Move one gate cancel back to the slot of its audit record
  function void place_one(szp_gate_cancel_txn txn);
    order_rec_t out = txn.order();
    audit_rec_t rec;
    longint slot;
    if (!audited(txn.session, out, rec)) begin
      if (env.cycle > txn.last_beat + 16) begin
        szp_tb_log::error($sformatf("gate cancel for handle %0d at cycle %0d has no audit record",
                                    out.handle, txn.first_beat));
        placed[txn.id] = 1;
      end
      return;
    end
    placed[txn.id] = 1;
    slot = (env.cycle & ~longint'(32'hFFFF_FFFF)) | longint'(rec.slot);
    if (slot > env.cycle) slot -= longint'(1) << 32;
    if (slot % env.num_sessions != txn.session || slot + LEDGER_STAGE >= txn.first_beat) return;
    if (slot + env.board.hold <= env.cycle) begin
      szp_tb_log::error($sformatf(
                        "gate cancel for handle %0d in slot %0d seen too late to place (cycle %0d)",
                        out.handle, slot, env.cycle));
      return;
    end
    foreach (env.board.serial[position]) begin
      if (env.board.serial[position] == txn) begin
        env.board.serial.delete(position);
        break;
      end
    end
    txn.slot = slot;
    txn.done_cycle = slot - 1;
    env.board.insert_serial(txn);
    gate_slot[int'(out.handle)] = slot;
    gate_cancels_placed++;
  endfunction
endclass

typedef enum int {
  RACE_NO_REQUEST,
  RACE_LATE_REPLACE,
  RACE_LATE_CANCEL,
  RACE_EARLY_REPLACE,
  RACE_EARLY_REFUSED,
  RACE_EARLY_CANCEL
} race_request_e;

typedef enum int {
  RACE_FILL_ALL,
  RACE_PARTIAL,
  RACE_CANCELLED,
  RACE_REJECTED,
  RACE_ACK,
  RACE_REPLACED,
  RACE_REPLACE_REJECTED,
  RACE_CANCEL_REJECTED
} race_report_e;

class szp_race_plan;
  race_request_e request;
  race_report_e report;
  int request_offset;
  int report_offset;
  bit behind_request;
endclass

// One order at a time: a kill, a client request and a report within a few slots of each other
class szp_test_gate_cancel_replace_race extends szp_test_race_base;
  szp_race_plan plans[$];
  longint gate_lead[MAX_SESSIONS];
  int reached[string];
  int weak_case;
  int trials;
  int missed;
  localparam int CALIBRATION_OFFSET = 40;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  function void add(race_request_e request, race_report_e report, int request_offset,
                    int report_offset, bit behind_request = 0);
    szp_race_plan plan = new();
    plan.request = request;
    plan.report = report;
    plan.request_offset = request_offset;
    plan.report_offset = report_offset;
    plan.behind_request = behind_request;
    plans.push_back(plan);
  endfunction

  // Offsets are in slots of the order's session
  function void make_plans();
    race_report_e late_reports[$] = '{RACE_FILL_ALL, RACE_PARTIAL, RACE_CANCELLED, RACE_REJECTED};
    foreach (late_reports[k]) begin
      for (int offset = -3; offset <= 3; offset++) add(RACE_NO_REQUEST, late_reports[k], 0, offset);
    end
    for (int offset = -3; offset <= 3; offset++) add(RACE_NO_REQUEST, RACE_ACK, 0, offset);
    foreach (late_reports[k]) begin
      for (int request = -3; request <= -1; request++) begin
        for (int offset = -3; offset <= 3; offset++) begin
          add(RACE_LATE_REPLACE, late_reports[k], request, offset);
          if (late_reports[k] inside {RACE_FILL_ALL, RACE_CANCELLED})
            add(RACE_LATE_CANCEL, late_reports[k], request, offset);
        end
      end
    end
    for (int offset = 0; offset <= 3; offset++) begin
      add(RACE_EARLY_REPLACE, RACE_FILL_ALL, 0, offset, 1);
      add(RACE_EARLY_REPLACE, RACE_PARTIAL, 0, offset, 1);
      add(RACE_EARLY_REFUSED, RACE_FILL_ALL, 0, offset, 1);
    end
    for (int offset = -3; offset <= 3; offset++) begin
      add(RACE_EARLY_REPLACE, RACE_REPLACED, 0, offset);
      add(RACE_EARLY_REPLACE, RACE_REPLACE_REJECTED, 0, offset);
      add(RACE_EARLY_REPLACE, RACE_FILL_ALL, 0, offset);
      add(RACE_EARLY_REFUSED, RACE_FILL_ALL, 0, offset);
      add(RACE_EARLY_CANCEL, RACE_CANCEL_REJECTED, 0, offset);
      add(RACE_EARLY_CANCEL, RACE_FILL_ALL, 0, offset);
    end
  endfunction

  // Slot of the session at or after a cycle
  function longint session_slot(longint cycle, int session);
    longint slot = cycle;
    while (slot % env.num_sessions != session) slot++;
    return slot;
  endfunction

  function exec_rec_t report_of(int session, race_report_e kind, szp_txn order, longint leaves);
    case (kind)
      RACE_FILL_ALL: return env.report_for(session, EXEC_FILL, order, leaves, 1000);
      RACE_PARTIAL: return env.report_for(session, EXEC_PARTIAL_FILL, order, 1, 1000);
      RACE_CANCELLED: return env.report_for(session, EXEC_CANCELLED, order);
      RACE_REJECTED: return env.report_for(session, EXEC_REJECTED, order);
      RACE_ACK: return env.report_for(session, EXEC_ACK, order);
      RACE_REPLACED: return env.report_for(session, EXEC_REPLACED, order);
      RACE_REPLACE_REJECTED: return env.report_for(session, EXEC_REPLACE_REJECTED, order);
      default: return env.report_for(session, EXEC_CANCEL_REJECTED, order);
    endcase
  endfunction

  // Order state and flagged reports against the model
  task check_order_row(szp_txn order, string what);
    bit hit;
    logic [LIMIT_ENTRY_W-1:0] data;
    logic [31:0] count;
    order_rec_t out = order.out_image;
    szp_model_order state = env.model.orders.exists(
        int'(out.handle)
    ) ? env.model.orders[int'(out.handle)] : null;
    env.read(REG_ANOMALY_COUNT, count);
    if (int'(count) != env.model.anomaly_count) begin
      szp_tb_log::error($sformatf("%s: ANOMALY_COUNT reads %0d, the model counts %0d", what, count,
                                  env.model.anomaly_count));
    end
    if (state == null || state.generation != int'(out.generation)) return;
    env.read_row(2, int'(out.handle), 0, 16, hit, data);
    if (data[1] != state.live || data[4] != (state.live && state.cancel_pending) ||
        data[3] != (state.live && state.replace_pending) || data[359:328] != 32'(state.filled) ||
        wide_t'(data[455:360]) != szp_gate_model::reserved_notional(state) ||
        wide_t'(data[487:456]) != szp_gate_model::reserved_quantity(state)) begin
      szp_tb_log::error($sformatf(
                        "%s: handle %0d reads flags %02h filled %0d R %0d Q %0d, the model holds live %0d cancel %0d replace %0d filled %0d R %0d Q %0d",
                        what, out.handle, data[7:0], data[359:328], data[455:360], data[487:456],
                        state.live, state.cancel_pending, state.replace_pending, state.filled,
                        szp_gate_model::reserved_notional(state),
                        szp_gate_model::reserved_quantity(state)));
    end
  endtask

  task trial(szp_race_plan plan, int number);
    int session = number % env.num_sessions;
    int account = 1 + number % 6;
    int stride = env.num_sessions;
    bit by_session = number % 3 == 2;
    bit early = plan.request inside {RACE_EARLY_REPLACE, RACE_EARLY_REFUSED, RACE_EARLY_CANCEL};
    bit late = plan.request inside {RACE_LATE_REPLACE, RACE_LATE_CANCEL};
    longint quantity = 10;
    longint filled = 0;
    longint request_done = -1;
    longint gate;
    longint tk;
    order_rec_t request_rec;
    exec_rec_t report_rec;
    szp_txn order;
    szp_txn request;
    szp_txn report_txn;
    szp_kill_event kill;
    string label;
    bit on_target;

    // Order of the target, partly filled when a refused replace needs it
    place(session, account, 4096 + number, quantity, 1000, order);
    if (order == null || order.on_reject_port) begin
      szp_tb_log::error($sformatf("trial %0d: the target order was not accepted", number));
      return;
    end
    if (plan.request == RACE_EARLY_REFUSED || number % 4 == 1) begin
      report(session, EXEC_PARTIAL_FILL, order, 3, 1000);
      filled = 3;
    end
    begin
      order_rec_t out = order.out_image;
      gate_slot.delete(int'(out.handle));
    end

    // Prepare the kill registers
    wait_kill_idle();
    if (!by_session) env.write(REG_KILL_ACCOUNT, 32'(account));

    // Early request completes a few cycles after Tk, before the boundary
    if (early) begin
      case (plan.request)
        RACE_EARLY_REPLACE: request_rec = replace_of(session, order, quantity + 5, 1100);
        RACE_EARLY_REFUSED: request_rec = replace_of(session, order, filled, 1100);
        default: request_rec = cancel_of(session, order);
      endcase
      request_done = session_slot(env.cycle + 40, session) - 1;
      env.decided[session].delete(request_rec.seq_num);
      env.send_order(session, request_rec, 0, request_done);
      if (plan.behind_request) begin
        report_rec = report_of(session, plan.report, order, quantity - filled);
        env.send_report(session, report_rec, 0, request_done + plan.report_offset * stride);
      end
      env.wait_until(request_done - 3 - write_lead);
    end

    // Kill the account or the session, with Tk on the phase of the session's own slots
    if (!early) env.wait_until(session_slot(env.cycle + write_lead + 2, session) - write_lead);
    if (by_session) kill_sessions(32'(1) << session, 0, 1);
    else kill_account(account, 1, 0, 1);
    kill = last_kill();
    if (kill == null) return;
    tk = kill.write_cycle;
    gate = session_slot(tk + gate_lead[session], session);

    // Late request ahead of the predicted gate cancel
    if (late) begin
      if (plan.request == RACE_LATE_REPLACE) request_rec = replace_of(session, order, quantity + 5, 1100);
      else request_rec = cancel_of(session, order);
      request_done = gate + plan.request_offset * stride - 1;
      env.decided[session].delete(request_rec.seq_num);
      env.send_order(session, request_rec, 0, request_done);
    end

    // Report placed against the predicted gate cancel
    if (!plan.behind_request) begin
      report_rec = report_of(session, plan.report, order, quantity - filled);
      env.send_report(session, report_rec, 0, gate + plan.report_offset * stride - 1);
    end

    // Decisions, gate cancels and the order state
    if (early || late) begin
      env.wait_decision(session, request_rec.seq_num, request);
      if (plan.request == RACE_LATE_REPLACE) expect_reason(request, REASON_KILLED, "replace behind the boundary");
      if (plan.request == RACE_EARLY_REPLACE && (plan.behind_request ? plan.report_offset > 0 : 1))
        expect_reason(request, REASON_NONE, "replace ahead of the boundary");
      if (plan.request == RACE_EARLY_REFUSED && (plan.behind_request ? plan.report_offset > 0 : 1))
        expect_reason(request, REASON_QTY_BELOW_FILLED, "replace below the filled quantity");
    end
    wait_kill_done();
    env.wait_quiet(8);
    report_txn = env.last_report[session];
    check_order_row(order, $sformatf("trial %0d", number));

    // Note the slots that were reached
    if (report_txn != null) begin
      order_rec_t out = order.out_image;
      bit sent = gate_slot.exists(int'(out.handle));
      // A gate cancel after a cancel reject is the one sent again after the refusal, so the
      // spacing is taken from the planned slot of the first one, which L dropped
      bit sent_again = sent && plan.report == RACE_CANCEL_REJECTED
          && gate_slot[int'(out.handle)] > report_txn.slot;
      longint gate_seen = (sent && !sent_again) ? gate_slot[int'(out.handle)] : gate;
      int report_gap = int'((report_txn.slot - gate_seen) / stride);
      int request_gap = request == null ? 99 : int'((request.slot - gate_seen) / stride);
      int behind_gap = request == null ? 99 : int'((report_txn.slot - request.slot) / stride);
      if (sent && !late && plan.request != RACE_EARLY_CANCEL &&
          (gate_lead[session] == 0 || gate_seen - tk < gate_lead[session]))
        gate_lead[session] = gate_seen - tk;
      label = $sformatf("%s/%s request %0d report %0d behind %0d gate %s",
                        plan.request.name(), plan.report.name(), request_gap, report_gap,
                        behind_gap, sent_again ? "dropped, sent again" : sent ? "sent" : "dropped");
      reached[label]++;
      if (plan.behind_request) on_target = behind_gap == plan.report_offset;
      else on_target = report_gap == plan.report_offset && (!late || request_gap == plan.request_offset);
      if (!on_target && plan.report_offset != CALIBRATION_OFFSET) begin
        missed++;
        step($sformatf("trial %0d off its planned spacing (request %0d, report %0d): %s", number,
                       plan.request_offset, plan.report_offset, label));
      end
      if (plan.request == RACE_LATE_REPLACE && plan.report == RACE_FILL_ALL && sent &&
          request_gap < 0 && report_gap > 0 && report_gap - request_gap <= 3)
        weak_case++;
      if (number % 16 == 0 || env.num_sessions == 1 && number < 4) step($sformatf("trial %0d: %s", number, label));
    end

    // Release, and end the order after the release boundary
    if (by_session) kill_sessions(0);
    else kill_account(account, 0);
    env.wait_cycles(int'(KILL_DELAY) + 4);
    begin
      order_rec_t out = order.out_image;
      szp_model_order state = env.model.orders[int'(out.handle)];
      if (state.live && state.generation == int'(out.generation))
        report(session, EXEC_CANCELLED, order);
    end
    trials++;
  endtask

  task run();
    int first = 0;
    int count;
    venue_off();
    bring_up(8, 8);
    race_setup();
    calibrate();
    make_plans();
    count = plans.size();
    void'($value$plusargs("first=%d", first));
    void'($value$plusargs("trials=%d", count));
    for (int session = 0; session < MAX_SESSIONS; session++) gate_lead[session] = 0;

    // Learn where the gate cancel of a lone order lands
    step("calibrate the gate cancel slot");
    for (int number = 0; number < env.num_sessions; number++) begin
      szp_race_plan plan = new();
      plan.request = RACE_NO_REQUEST;
      plan.report = RACE_ACK;
      plan.report_offset = CALIBRATION_OFFSET;
      trial(plan, number);
    end
    for (int session = 0; session < env.num_sessions; session++) begin
      step($sformatf("session %0d: gate cancel %0d cycles after Tk", session, gate_lead[session]));
      if (gate_lead[session] == 0) szp_tb_log::error($sformatf("no gate cancel seen on session %0d", session));
    end

    step($sformatf("%0d race trials", count));
    for (int index = first; index < first + count && index < plans.size(); index++) begin
      trial(plans[index], env.num_sessions + index);
      if (index % 32 == 31) step($sformatf("%0d trials done", index + 1 - first));
    end

    foreach (reached[label]) $display("reached %0d: %s", reached[label], label);
    step($sformatf("%0d trials, %0d gate cancels placed, %0d with a killed replace and a full fill behind both",
                   trials, gate_cancels_placed, weak_case));
    expect_reached(missed == 0, "every trial at its planned spacing");
    expect_reached(weak_case > 0 || count < plans.size(),
                   "a refused replace and a sent gate cancel within three slots ahead of a full fill");
    finish_kill_checks();
  endtask
endclass

// Random traffic with kills, releases and mass cancels at random times
class szp_test_random_kill_mix extends szp_test_race_base;
  bit traffic_done;
  int kills;
  int disconnects;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // Kill one target, wait a while and release it
  task kill_and_release();
    int choice = int'($urandom_range(9));
    int session = int'($urandom_range(env.active_sessions - 1));
    int account = int'($urandom_range(15));
    logic [31:0] mask = '0;
    for (int index = 0; index < env.num_sessions; index++) mask[index] = env.model.kill.session_on[index];

    // Kill
    if (choice < 5) begin
      step($sformatf("kill account %0d", account));
      kill_account(account, 1);
    end else if (choice < 7) begin
      step($sformatf("kill session %0d", session));
      kill_sessions(mask | (32'(1) << session));
    end else if (choice < 8) begin
      step("kill every session");
      kill_global(1);
    end else begin
      step($sformatf("link_up of session %0d falls", session));
      session_control(session, 1);
      wait_kill_idle();
      set_link(session, 0);
      env.wait_cycles(4);
      disconnects++;
    end
    kills++;
    env.wait_cycles(int'($urandom_range(1200)));

    // Release
    if (choice < 5) begin
      kill_account(account, 0);
    end else if (choice == 7) begin
      kill_global(0);
    end else begin
      if (choice >= 8) begin
        set_link(session, 1);
        env.wait_cycles(4);
        session_control(session, 0);
      end
      for (int index = 0; index < env.num_sessions; index++) mask[index] = env.model.kill.session_on[index];
      kill_sessions(mask & ~(32'(1) << session));
    end
    step("released");
  endtask

  task run();
    int records = 3000;
    void'($value$plusargs("records=%d", records));
    bring_up(16, 16);
    race_setup();
    step($sformatf("%0d random records on %0d sessions with kills", records, env.active_sessions));
    fork
      begin
        env.random_traffic(env.active_sessions, records);
        traffic_done = 1;
      end
      begin
        env.wait_cycles(500);
        while (!traffic_done) begin
          kill_and_release();
          env.wait_cycles(int'(200 + $urandom_range(1500)));
        end
      end
    join
    env.wait_quiet();
    step($sformatf("%0d kills (%0d by disconnect), %0d gate cancels placed", kills, disconnects,
                   gate_cancels_placed));
    expect_reached(kills >= 3, "three kills during the traffic");
    expect_reached(env.board.reason_seen.exists(REASON_KILLED), "orders rejected as KILLED");
    expect_reached(gate_cancels_placed > 0, "gate cancels sent");
    finish_kill_checks();
  endtask
endclass
