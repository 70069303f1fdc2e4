// Records that meet on one order, handle or account in nearby slots

// A report matches only an order whose new order reached the ledger stage before the report's
// slot, and the report of a slot takes effect before its order. A report that names the handle,
// generation and COID that a new order is about to take therefore matches nothing while that
// order is in flight, in its own slot or up to its ledger stage, and matches the order after it.
class szp_test_handle_same_slot extends szp_test_timed;
  localparam int ACCOUNT_BASE = 4;
  localparam int INSTRUMENT = 2;
  localparam int TIGHT_INSTRUMENT = 5;
  localparam longint TIGHT_LONG = 15;
  localparam longint PRICE = 1000;

  u64_t next_coid[MAX_SESSIONS];
  int flagged;
  int later;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // Report naming the handle that the next new order takes, with generation 0 of a fresh handle
  function exec_rec_t naming(int session, logic [7:0] msg_type, order_rec_t rec, int handle,
                             int side, longint quantity);
    return szp_tb_records::report(msg_type, session, env.venues[session].next_seq++, rec.coid,
                                  int'(rec.account), u64_t'(rec.instrument), side, handle, 0,
                                  quantity, PRICE);
  endfunction

  function order_rec_t buy(int session, int instrument, longint quantity);
    next_coid[session]++;
    return new_with(session, next_coid[session], ACCOUNT_BASE + session, instrument, 0, quantity,
                    PRICE);
  endfunction

  // Complete the order and the report in slots of one session, the report the given number of
  // own slots later, and check the decision
  task pair(int session, order_rec_t rec, exec_rec_t report_rec, int report_slots, int reason,
            string what, output szp_txn txn);
    longint done = env.cycle + 40;
    order_at(session, rec, done);
    env.send_report(session, report_rec, 0, done + longint'(report_slots * env.num_sessions));
    decision_of(session, rec, reason, what, txn);
    env.wait_quiet(4);
    if (txn != null && env.last_report[session] != null) begin
      expect_reached(env.last_report[session].slot ==
                     txn.slot + longint'(report_slots * env.num_sessions),
                     $sformatf("%s: report %0d own slots after the order", what, report_slots));
    end
  endtask

  // Flagged report count after the last report's ledger stage
  task expect_flagged(int added, string what);
    logic [31:0] count;
    env.wait_cycles(int'(LEDGER_STAGE) + 4);
    env.read(REG_ANOMALY_COUNT, count);
    if (int'(count) != flagged + added) begin
      szp_tb_log::error($sformatf("%s: %0d flagged reports, expected %0d", what,
                                  int'(count) - flagged, added));
    end
    flagged = int'(count);
  endtask

  task expect_position(int session, int instrument, longint expected, string what);
    bit hit;
    logic [LIMIT_ENTRY_W-1:0] data;
    env.read_row(1, ACCOUNT_BASE + session, env.instrument_id(instrument), 2, hit, data);
    if ((hit ? longint'($signed(data[63:0])) : 0) != expected) begin
      szp_tb_log::error($sformatf("%s: session %0d position on instrument %0d is %0d, expected %0d",
                                  what, session, instrument, hit ? $signed(data[63:0]) : 0,
                                  expected));
    end
  endtask

  // Order state by handle: live flag, filled quantity and reserved notional
  task expect_order_state(szp_txn txn, bit live, longint filled, longint notional,
                          string what);
    bit hit;
    logic [LIMIT_ENTRY_W-1:0] data;
    order_rec_t out;
    if (txn == null) return;
    out = txn.out_image;
    env.read_row(2, int'(out.handle), 0, 16, hit, data);
    if (data[1] != live || data[15:8] != out.generation || longint'(data[359:328]) != filled ||
        longint'(data[455:360]) != notional) begin
      szp_tb_log::error($sformatf(
                        "%s: handle %0d reads live %0d generation %0d filled %0d R %0d, expected %0d %0d %0d %0d",
                        what, out.handle, data[1], data[15:8], data[359:328], data[455:360], live,
                        out.generation, filled, notional));
    end
  endtask

  task expect_handle(szp_txn txn, int handle, string what);
    order_rec_t out;
    if (txn == null || txn.on_reject_port) return;
    out = txn.out_image;
    if (int'(out.handle) != handle || out.generation != 0) begin
      szp_tb_log::error($sformatf("%s: handle %0d generation %0d, expected fresh handle %0d",
                                  what, out.handle, out.generation, handle));
    end
  endtask

  task run_session(int session);
    order_rec_t rec;
    szp_txn txn;
    int handle;
    longint position = 0;
    longint tight_position = 0;
    int unattributed_before;
    int unknown_before;

    step($sformatf("session %0d: fill naming the handle its new order takes in the same slot",
                   session));
    handle = env.model.next_fresh;
    unattributed_before = env.model.anomaly_kinds[ANOMALY_UNATTRIBUTED];
    rec = buy(session, INSTRUMENT, 10);
    pair(session, rec, naming(session, EXEC_PARTIAL_FILL, rec, handle, 0, 4), 0, REASON_NONE,
         "order with a fill in its slot", txn);
    expect_handle(txn, handle, "order with a fill in its slot");
    expect_flagged(1, "fill in the order's own slot");
    expect_reached(env.model.anomaly_kinds[ANOMALY_UNATTRIBUTED] == unattributed_before + 1,
                   "fill in the order's own slot unattributed");
    position += 4;
    expect_position(session, INSTRUMENT, position, "unattributed fill reaches the position");
    expect_order_state(txn, 1, 0, 10 * PRICE, "order untouched by the fill in its slot");
    report(session, EXEC_FILL, txn, 10, PRICE);
    position += 10;
    expect_order_state(txn, 0, 10, 0, "order filled afterwards");

    step($sformatf("session %0d: the same fill %0d own slots after the order", session, later));
    handle = env.model.next_fresh;
    rec = buy(session, INSTRUMENT, 10);
    pair(session, rec, naming(session, EXEC_PARTIAL_FILL, rec, handle, 0, 4), later, REASON_NONE,
         "order with a fill in a later slot", txn);
    expect_handle(txn, handle, "order with a fill in a later slot");
    expect_flagged(0, "fill in a later slot than the order");
    position += 4;
    expect_position(session, INSTRUMENT, position, "matched fill reaches the position");
    expect_order_state(txn, 1, 4, 6 * PRICE, "order partly filled");
    report(session, EXEC_FILL, txn, 6, PRICE);
    position += 6;
    expect_order_state(txn, 0, 10, 0, "order filled afterwards");

    step($sformatf("session %0d: venue cancel naming the handle in the order's slot", session));
    handle = env.model.next_fresh;
    unknown_before = env.model.anomaly_kinds[ANOMALY_UNKNOWN];
    rec = buy(session, INSTRUMENT, 10);
    pair(session, rec, naming(session, EXEC_CANCELLED, rec, handle, 0, 0), 0, REASON_NONE,
         "order with a cancel in its slot", txn);
    expect_handle(txn, handle, "order with a cancel in its slot");
    expect_flagged(1, "cancel in the order's own slot");
    expect_reached(env.model.anomaly_kinds[ANOMALY_UNKNOWN] == unknown_before + 1,
                   "cancel in the order's own slot unknown");
    expect_order_state(txn, 1, 0, 10 * PRICE, "order live after the cancel in its slot");
    report(session, EXEC_CANCELLED, txn);
    expect_flagged(0, "cancel after the order");
    expect_order_state(txn, 0, 0, 0, "order cancelled afterwards");
    expect_position(session, INSTRUMENT, position, "cancels leave the position");

    step($sformatf("session %0d: fill in the slot pushes the position past max_long", session));
    handle = env.model.next_fresh;
    rec = buy(session, TIGHT_INSTRUMENT, 10);
    pair(session, rec, naming(session, EXEC_PARTIAL_FILL, rec, handle, 0, 10), 0,
         REASON_POSITION_LONG_LIMIT, "order behind a fill in its slot", txn);
    expect_flagged(1, "fill ahead of a rejected order");
    tight_position += 10;
    expect_position(session, TIGHT_INSTRUMENT, tight_position, "fill ahead of the reject");
    if (env.model.next_fresh != handle) begin
      szp_tb_log::error($sformatf("a rejected order moved the next fresh handle from %0d to %0d",
                                  handle, env.model.next_fresh));
    end

    step($sformatf("session %0d: sell back, then the fill %0d own slots after the order",
                   session, later));
    env.send_report(session, naming(session, EXEC_FILL, rec, handle, 1, 10));
    env.wait_quiet(4);
    expect_flagged(1, "unattributed sell");
    tight_position -= 10;
    expect_position(session, TIGHT_INSTRUMENT, tight_position, "position back to zero");
    rec = buy(session, TIGHT_INSTRUMENT, 10);
    pair(session, rec, naming(session, EXEC_FILL, rec, handle, 0, 10), later, REASON_NONE,
         "order ahead of the fill", txn);
    expect_handle(txn, handle, "order ahead of the fill");
    expect_flagged(0, "fill matched after the order");
    tight_position += 10;
    expect_position(session, TIGHT_INSTRUMENT, tight_position, "matched fill");
    expect_order_state(txn, 0, 10, 0, "order filled in full");
    expect_order(session, buy(session, TIGHT_INSTRUMENT, TIGHT_LONG - 9),
                 REASON_POSITION_LONG_LIMIT, "one past max_long after the fill", txn);
  endtask

  // Partial fills from one to the given number of own slots after their orders. Each fill is
  // expected to match only when its slot comes after the order's ledger stage, and otherwise to
  // be unattributed, reach the position and leave the order untouched.
  task scan(int session, int slots);
    order_rec_t rec;
    szp_txn txn;
    int handle;
    int unattributed_before;
    logic [31:0] count;
    longint position = 0;
    string outcomes = "";
    for (int offset = 1; offset <= slots; offset++) begin
      bit attributed = longint'(offset * env.num_sessions) > LEDGER_STAGE;
      string what = $sformatf("fill %0d own slots after the order", offset);
      handle = env.model.next_fresh;
      unattributed_before = env.model.anomaly_kinds[ANOMALY_UNATTRIBUTED];
      rec = buy(session, INSTRUMENT, 10);
      pair(session, rec, naming(session, EXEC_PARTIAL_FILL, rec, handle, 0, 1), offset,
           REASON_NONE, {"order with a ", what}, txn);
      expect_handle(txn, handle, {"order with a ", what});

      // Check the flag, the model's kind and the state the fill leaves
      env.wait_cycles(int'(LEDGER_STAGE) + 4);
      env.read(REG_ANOMALY_COUNT, count);
      outcomes = {outcomes, int'(count) == flagged ? " m" : " F"};
      expect_flagged(attributed ? 0 : 1, what);
      expect_reached(env.model.anomaly_kinds[ANOMALY_UNATTRIBUTED]
                     == unattributed_before + (attributed ? 0 : 1),
                     $sformatf("%s %s in the model", what,
                               attributed ? "matched" : "unattributed"));
      position += 1;
      expect_position(session, INSTRUMENT, position, {what, " reaches the position"});
      expect_order_state(txn, 1, attributed ? 1 : 0, (attributed ? 9 : 10) * PRICE,
                         {"order after a ", what});

      // End the order before the next distance
      report(session, EXEC_CANCELLED, txn);
      expect_flagged(0, {"venue cancel after a ", what});
      expect_order_state(txn, 0, attributed ? 1 : 0, 0, {"order cancelled after a ", what});
    end
    step($sformatf("session %0d: fills 1 to %0d own slots after their orders, m matched, F flagged:%s",
                   session, slots, outcomes));
  endtask

  task run();
    szp_instrument_entry tight;
    logic [31:0] count;
    int scan_slots = 0;
    // By default the later reports complete 32 cycles or more after their orders, as from a venue
    // that has seen the forwarded order
    later = (32 + env.num_sessions - 1) / env.num_sessions;
    void'($value$plusargs("later=%d", later));
    if (longint'(later * env.num_sessions) <= LEDGER_STAGE) begin
      szp_tb_log::error($sformatf("+later=%0d puts the report at or before the ledger stage %s",
                                  later, "of its order"));
    end
    void'($value$plusargs("scan=%d", scan_slots));
    venue_off();
    bring_up(ACCOUNT_BASE + MAX_SESSIONS, 8);
    tight = env.open_instrument();
    tight.max_long = TIGHT_LONG;
    env.stage_instrument(TIGHT_INSTRUMENT, tight);
    env.commit_and_settle();
    env.read(REG_ANOMALY_COUNT, count);
    flagged = int'(count);
    for (int session = 0; session < env.num_sessions; session++) begin
      next_coid[session] = 64'h5100_0000 + (u64_t'(session) << 16);
      if (scan_slots > 0) scan(session, scan_slots);
      else run_session(session);
    end
    env.finish_checks();
  endtask
endclass

// Two records that meet on one order, COID or account, the second from a few slots before the
// first to a few past its ledger stage. Each case expects the outcome that the order of the two
// slots decides. The cases across sessions run only in a build with more than one session.
class szp_test_slot_probe extends szp_test_timed;
  localparam int ACCOUNT = 6;
  localparam int TIGHT_ACCOUNT = 7;
  localparam longint PRICE = 1000;

  int first;
  int last;
  string only;
  string summary[string];
  int flagged;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task flagged_since(output int added);
    logic [31:0] count;
    env.wait_cycles(int'(LEDGER_STAGE) + 4);
    env.read(REG_ANOMALY_COUNT, count);
    added = int'(count) - flagged;
    flagged = int'(count);
  endtask

  // Offset in cycles of a record that comes the given number of own slots after another
  function longint after(int slots);
    return longint'(slots * env.num_sessions);
  endfunction

  // Resting order of 10 at PRICE, acknowledged
  task rest(int account, output szp_txn order);
    new_order(0, account, env.instrument_id(3), 0, 10, PRICE, REASON_NONE, "resting order", order);
    if (order != null) report(0, EXEC_ACK, order);
  endtask

  // End an order at the venue, whatever its state
  task close(szp_txn order);
    if (order == null || order.on_reject_port) return;
    report(0, EXEC_CANCELLED, order);
  endtask

  function void note(string probe, int offset, bit good);
    if (!summary.exists(probe)) summary[probe] = "";
    summary[probe] = {summary[probe], $sformatf(" %0d%s", offset, good ? "" : "!")};
  endfunction

  function longint slot_of(longint done_cycle, int session);
    longint slot = done_cycle + 1;
    while (slot % longint'(env.num_sessions) != longint'(session)) slot++;
    return slot;
  endfunction

  task close_on(int session, szp_txn order);
    if (order == null || order.on_reject_port) return;
    report(session, EXEC_CANCELLED, order);
  endtask

  // Client record first, report the given own slots later, or the report first for a negative
  // offset
  task pair_at(order_rec_t rec, exec_rec_t report_rec, int offset, int reason, string what,
               output szp_txn txn);
    longint done = env.cycle + 60;
    order_at(0, rec, done);
    env.send_report(0, report_rec, 0, done + after(offset));
    decision_of(0, rec, reason, what, txn);
    env.wait_quiet(4);
  endtask

  task run_probe(string probe, int offset);
    szp_txn order;
    szp_txn other;
    szp_txn txn;
    order_rec_t rec;
    int added;
    int errors = szp_tb_log::errors;
    bit across = probe inside {"order_after_order_cross", "order_after_fill_cross"};
    string what = $sformatf("%s at %0d %s", probe, offset, across ? "cycles" : "own slots");
    flagged_since(added);
    case (probe)
      // Client cancel after its new order, at least six cycles apart on one stream
      "cancel_after_new": begin
        u64_t coid;
        longint done = env.cycle + 60;
        if (after(offset) < 6) return;
        rec = env.clients[0].new_order(ACCOUNT, env.instrument_id(3), 0, 10, PRICE, coid);
        order_at(0, rec, done);
        other = null;
        begin
          order_rec_t cancel = env.clients[0].make(TYPE_CANCEL, coid, ACCOUNT,
                                                   env.instrument_id(3), 0, 0, 0);
          order_at(0, cancel, done + after(offset));
          decision_of(0, rec, REASON_NONE, {what, ", new order"}, order);
          decision_of(0, cancel, REASON_NONE, {what, ", cancel"}, txn);
        end
        env.wait_quiet(4);
        close(order);
      end
      // Partial fill of an order whose cancel is accepted
      "fill_after_cancel": begin
        rest(ACCOUNT, order);
        pair_at(cancel_of(0, order), env.report_for(0, EXEC_PARTIAL_FILL, order, 4, PRICE),
                offset, REASON_NONE, what, txn);
        flagged_since(added);
        if (added != 0) szp_tb_log::error($sformatf("%s: fill flagged", what));
        close(order);
      end
      // Partial fill of an order whose raising replace is accepted
      "fill_after_replace": begin
        rest(ACCOUNT, order);
        pair_at(replace_of(0, order, 20, PRICE), env.report_for(0, EXEC_PARTIAL_FILL, order, 4,
                PRICE), offset, REASON_NONE, what, txn);
        flagged_since(added);
        if (added != 0) szp_tb_log::error($sformatf("%s: fill flagged", what));
        close(order);
      end
      // Client cancel against the fill that ends the order
      "cancel_after_fill": begin
        rest(ACCOUNT, order);
        pair_at(cancel_of(0, order), env.report_for(0, EXEC_FILL, order, 10, PRICE), -offset,
                offset >= 0 ? REASON_UNKNOWN_ORDER : REASON_NONE, what, txn);
        close(order);
      end
      // New order on the COID of an order that the venue cancels
      "new_after_end": begin
        order_rec_t out;
        rest(ACCOUNT, order);
        if (order == null) return;
        out = order.out_image;
        rec = env.clients[0].make(TYPE_NEW, out.coid, ACCOUNT, env.instrument_id(3), 0, 10, PRICE);
        pair_at(rec, env.report_for(0, EXEC_CANCELLED, order), -offset,
                offset >= 0 ? REASON_NONE : REASON_DUPLICATE_COID, what, txn);
        close(txn);
      end
      // Lowering replace against a partial fill above the new quantity
      "replace_after_fill": begin
        rest(ACCOUNT, order);
        pair_at(replace_of(0, order, 5, PRICE), env.report_for(0, EXEC_PARTIAL_FILL, order, 6,
                PRICE), -offset, offset >= 0 ? REASON_QTY_BELOW_FILLED : REASON_NONE, what, txn);
        close(order);
      end
      // New order of an account whose open buy notional a fill of another order releases
      "new_after_fill": begin
        u64_t coid;
        rest(TIGHT_ACCOUNT, order);
        rec = env.clients[0].new_order(TIGHT_ACCOUNT, env.instrument_id(4), 0, 8, PRICE, coid);
        pair_at(rec, env.report_for(0, EXEC_PARTIAL_FILL, order, 4, PRICE), -offset,
                offset >= 0 ? REASON_NONE : REASON_OPEN_BUY_LIMIT, what, txn);
        close(order);
        close(txn);
      end
      // Venue refusal of a cancel, which takes effect only 8 slots (cycles) or more after the
      // cancel
      "refusal_after_cancel": begin
        if (offset < 0) return;
        rest(ACCOUNT, order);
        pair_at(cancel_of(0, order), env.report_for(0, EXEC_CANCEL_REJECTED, order), offset,
                REASON_NONE, what, txn);
        flagged_since(added);
        if (added != (after(offset) >= 8 ? 0 : 1)) begin
          szp_tb_log::error($sformatf("%s: %0d flagged reports", what, added));
        end
        close(order);
      end
      // New orders of one account on two sessions, the second completing the given cycles after
      // the first, so that the one in the earlier slot takes the room and the other is refused
      "order_after_order_cross": begin
        u64_t coid;
        order_rec_t second;
        longint done = env.cycle + 60;
        bit first_earlier;
        if (env.num_sessions < 2) return;
        rec = env.clients[0].new_order(TIGHT_ACCOUNT, env.instrument_id(3), 0, 10, PRICE, coid);
        second = env.clients[1].new_order(TIGHT_ACCOUNT, env.instrument_id(4), 0, 8, PRICE, coid);
        first_earlier = slot_of(done, 0) < slot_of(done + longint'(offset), 1);
        order_at(0, rec, done);
        order_at(1, second, done + longint'(offset));
        decision_of(0, rec, first_earlier ? REASON_NONE : REASON_OPEN_BUY_LIMIT,
                    {what, ", session 0"}, txn);
        decision_of(1, second, first_earlier ? REASON_OPEN_BUY_LIMIT : REASON_NONE,
                    {what, ", session 1"}, other);
        env.wait_quiet(4);
        close_on(0, txn);
        close_on(1, other);
      end
      // Fill on session 0 that releases room, and a new order of its account on session 1
      "order_after_fill_cross": begin
        u64_t coid;
        longint done;
        bit fill_earlier;
        if (env.num_sessions < 2) return;
        rest(TIGHT_ACCOUNT, order);
        rec = env.clients[1].new_order(TIGHT_ACCOUNT, env.instrument_id(4), 0, 8, PRICE, coid);
        done = env.cycle + 60;
        fill_earlier = slot_of(done, 0) < slot_of(done + longint'(offset), 1);
        env.send_report(0, env.report_for(0, EXEC_PARTIAL_FILL, order, 4, PRICE), 0, done);
        order_at(1, rec, done + longint'(offset));
        decision_of(1, rec, fill_earlier ? REASON_NONE : REASON_OPEN_BUY_LIMIT, what, txn);
        env.wait_quiet(4);
        close(order);
        close_on(1, txn);
      end
      default: szp_tb_log::error($sformatf("unknown probe %s", probe));
    endcase
    env.wait_quiet(4);
    flagged_since(added);
    note(probe, offset, szp_tb_log::errors == errors);
  endtask

  task run();
    string probes[$] = '{"fill_after_cancel", "fill_after_replace", "cancel_after_fill",
                         "new_after_end", "replace_after_fill", "new_after_fill",
                         "refusal_after_cancel", "cancel_after_new", "order_after_order_cross",
                         "order_after_fill_cross"};
    szp_account_entry tight;
    logic [31:0] count;
    first = -3;
    last = 14;
    only = "";
    void'($value$plusargs("first=%d", first));
    void'($value$plusargs("last=%d", last));
    void'($value$plusargs("probe=%s", only));
    venue_off();
    bring_up(8, 8);

    // Room for the resting order and 4 more, so that a new order of 8 needs a fill of 4 first
    tight = env.open_account();
    tight.open_buy = 96'(14 * PRICE);
    env.stage_account(TIGHT_ACCOUNT, tight);
    env.commit_and_settle();
    env.read(REG_ANOMALY_COUNT, count);
    flagged = int'(count);

    foreach (probes[k]) begin
      if (only != "" && only != probes[k]) continue;
      step($sformatf("%s from %0d to %0d own slots", probes[k], first, last));
      for (int offset = first; offset <= last; offset++) run_probe(probes[k], offset);
    end
    foreach (summary[probe]) step($sformatf("%s offsets, ! with errors:%s", probe, summary[probe]));
    env.finish_checks();
  endtask
endclass
