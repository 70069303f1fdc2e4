// Counterexamples of the protocol models as top-level scenarios

class szp_test_counterexample extends szp_test_timed;
  string scenario;

  function new(szp_tb_env env, string scenario);
    super.new(env);
    this.scenario = scenario;
  endfunction

  // Ledger and order-state readback against figures worked out by hand
  task expect_open(int account, bit sell, longint expected, string what);
    bit hit;
    logic [LIMIT_ENTRY_W-1:0] data;
    string side = "buy";
    if (sell) side = "sell";
    env.read_row(0, account, 0, 8, hit, data);
    if (wide_t'(data[128*sell+:128]) != wide_t'(expected)) begin
      szp_tb_log::error($sformatf("%s: account %0d open %s notional %0d, expected %0d", what,
                                  account, side, data[128*sell+:128], expected));
    end
  endtask

  task expect_position(int account, int instrument, longint expected, string what);
    bit hit;
    logic [LIMIT_ENTRY_W-1:0] data;
    env.read_row(1, account, env.instrument_id(instrument), 2, hit, data);
    if ((hit ? longint'($signed(data[63:0])) : 0) != expected) begin
      szp_tb_log::error($sformatf("%s: position of account %0d on instrument %0d is %0d, expected %0d",
                                  what, account, instrument, hit ? $signed(data[63:0]) : 0,
                                  expected));
    end
  endtask

  task expect_live(szp_txn order, bit live, string what);
    bit hit;
    logic [LIMIT_ENTRY_W-1:0] data;
    order_rec_t out;
    if (order == null) return;
    out = order.out_image;
    env.read_row(2, int'(out.handle), 0, 1, hit, data);
    if (data[1] != live || data[15:8] != out.generation) begin
      szp_tb_log::error($sformatf("%s: handle %0d reads live %0d generation %0d, expected %0d and %0d",
                                  what, out.handle, data[1], data[15:8], live, out.generation));
    end
  endtask

  // The count moves at the report's ledger stage, after the model has applied it
  task expect_anomalies(int earlier, int added, string what);
    logic [31:0] count;
    env.wait_cycles(int'(LEDGER_STAGE) + 4);
    env.read(REG_ANOMALY_COUNT, count);
    if (int'(count) != earlier + added) begin
      szp_tb_log::error($sformatf("%s: %0d flagged reports, expected %0d", what, int'(count) - earlier,
                                  added));
    end
  endtask

  task anomaly_count(output int count);
    logic [31:0] value;
    env.wait_cycles(int'(LEDGER_STAGE) + 4);
    env.read(REG_ANOMALY_COUNT, value);
    count = int'(value);
  endtask

  // Allocate every handle that has never been used, so that the next order takes a freed one
  task use_fresh_handles();
    int count = env.num_handles - env.model.next_fresh;
    u64_t coid;
    step($sformatf("%0d orders take the handles never used", count));
    for (int index = 0; index < count; index++) begin
      int session = index % env.num_sessions;
      env.clients[session].send(env.clients[session].new_order(7, env.instrument_id(7), 0, 1, 100,
                                                               coid));
      while (env.order_drivers[session].queue.size() > 2) env.wait_cycles(1);
    end
    env.wait_quiet();
    expect_reached(env.model.next_fresh == env.num_handles, "every fresh handle used");
  endtask

  task expect_reuse(szp_txn first, szp_txn second);
    order_rec_t was;
    order_rec_t now;
    if (first == null || second == null) return;
    was = first.out_image;
    now = second.out_image;
    if (now.handle != was.handle || now.generation != was.generation + 8'd1) begin
      szp_tb_log::error($sformatf("second order has handle %0d generation %0d, expected %0d and %0d",
                                  now.handle, now.generation, was.handle, was.generation + 8'd1));
    end
  endtask

  // Fill before the venue sees a price-raising replace
  task fill_during_replace();
    szp_txn order;
    szp_txn txn;
    new_order(0, 1, env.instrument_id(1), 0, 1, 100, REASON_NONE, "buy 1 at 100", order);
    expect_order(0, replace_of(0, order, 1, 200), REASON_NONE, "replace to 1 at 200", txn);
    expect_open(1, 0, 200, "replace pending");
    report(0, EXEC_FILL, order, 1, 100);
    expect_open(1, 0, 0, "filled under the old terms");
    expect_live(order, 1, "replace still pending");
    report(0, EXEC_REPLACED, order);
    expect_live(order, 0, "replace answered");
    expect_order(0, cancel_of(0, order), REASON_UNKNOWN_ORDER, "order ended", txn);
  endtask

  // Fill while a cancel or replace waits, then a refusal
  task refused_after_fill(bit replace);
    szp_txn order;
    szp_txn txn;
    order_rec_t rec;
    new_order(0, 1, env.instrument_id(2), 0, 2, 100, REASON_NONE, "buy 2 at 100", order);
    if (replace) expect_order(0, replace_of(0, order, 3, 100), REASON_NONE, "replace to 3", txn);
    else expect_order(0, cancel_of(0, order), REASON_NONE, "cancel", txn);
    report(0, EXEC_FILL, order, 2, 100);
    expect_live(order, 1, "filled with a request pending");
    expect_open(1, 0, replace ? 100 : 0, "filled with a request pending");
    report(0, replace ? EXEC_REPLACE_REJECTED : EXEC_CANCEL_REJECTED, order);
    expect_live(order, 0, "request refused with no leaves");
    expect_open(1, 0, 0, "request refused with no leaves");
    rec = order.out_image;
    expect_order(0, new_with(0, rec.coid, 1, 2, 0, 4, 100), REASON_NONE, "COID free again", txn);
  endtask

  // Fill of the new terms ahead of EXEC_REPLACED
  task fill_overtakes_replaced();
    szp_txn order;
    szp_txn txn;
    int earlier;
    new_order(0, 1, env.instrument_id(3), 0, 1, 100, REASON_NONE, "buy 1 at 100", order);
    expect_order(0, replace_of(0, order, 3, 100), REASON_NONE, "replace to 3", txn);
    anomaly_count(earlier);
    report(0, EXEC_FILL, order, 2, 100);
    expect_anomalies(earlier, 1, "overfill of the old leaves");
    expect_live(order, 1, "overfilled with the replace pending");
    expect_open(1, 0, 100, "overfilled with the replace pending");
    report(0, EXEC_REPLACED, order);
    expect_live(order, 1, "replace applied with one left");
    expect_open(1, 0, 100, "replace applied with one left");
    report(0, EXEC_FILL, order, 1, 100);
    expect_live(order, 0, "last fill");
    expect_position(1, 3, 3, "every fill in the position");
  endtask

  // Late fill naming a handle now held by the same COID on another instrument
  task generation_alias();
    szp_txn first;
    szp_txn second;
    int earlier;
    u64_t coid = 64'hA11A5;
    expect_order(0, new_with(0, coid, 1, 0, 0, 5, 100), REASON_NONE, "first order", first);
    report(0, EXEC_CANCELLED, first);
    use_fresh_handles();
    expect_order(0, new_with(0, coid, 1, 1, 0, 5, 100), REASON_NONE, "same COID on instrument 1",
                 second);
    expect_reuse(first, second);
    anomaly_count(earlier);
    report(0, EXEC_FILL, first, 3, 100);
    expect_anomalies(earlier, 1, "fill for the first order");
    expect_position(1, 0, 3, "fill reaches the instrument it names");
    expect_position(1, 1, 0, "second order's instrument untouched");
    expect_open(1, 0, 500, "second order's reservation");
    expect_live(second, 1, "second order");
  endtask

  // Flagged answers to requests that the venue's own cancel overtook
  task answer_after_venue_cancel();
    szp_txn order;
    szp_txn txn;
    int earlier;
    new_order(0, 1, env.instrument_id(4), 1, 5, 100, REASON_NONE, "sell 5", order);
    expect_order(0, replace_of(0, order, 6, 100), REASON_NONE, "replace to 6", txn);
    report(0, EXEC_CANCELLED, order);
    expect_open(1, 1, 0, "venue's own cancel");
    anomaly_count(earlier);
    report(0, EXEC_REPLACE_REJECTED, order);
    expect_anomalies(earlier, 1, "replace answer after the cancel");

    new_order(0, 1, env.instrument_id(4), 1, 5, 100, REASON_NONE, "sell 5", order);
    expect_order(0, cancel_of(0, order), REASON_NONE, "cancel", txn);
    report(0, EXEC_CANCELLED, order);
    anomaly_count(earlier);
    report(0, EXEC_CANCEL_REJECTED, order);
    expect_anomalies(earlier, 1, "cancel refusal after the cancel");
    expect_open(1, 1, 0, "nothing reserved");
  endtask

  // Flagged answer for an order whose handle was given to another order
  task answer_after_reuse();
    szp_txn first;
    szp_txn second;
    szp_txn txn;
    int earlier;
    new_order(0, 1, env.instrument_id(5), 0, 5, 100, REASON_NONE, "buy 5", first);
    expect_order(0, replace_of(0, first, 6, 100), REASON_NONE, "replace to 6", txn);
    report(0, EXEC_CANCELLED, first);
    use_fresh_handles();
    new_order(0, 1, env.instrument_id(5), 0, 4, 100, REASON_NONE, "order on the freed handle",
              second);
    expect_reuse(first, second);
    anomaly_count(earlier);
    report(0, EXEC_REPLACE_REJECTED, first);
    expect_anomalies(earlier, 1, "answer for the old order");
    expect_live(second, 1, "new order");
    expect_open(1, 0, 400, "new order's reservation");
    expect_order(0, replace_of(0, second, 8, 100), REASON_NONE, "new order has no replace pending",
                 txn);
  endtask

  // Late fill after the venue's cancel
  task fill_after_cancel();
    szp_txn order;
    int earlier;
    new_order(0, 1, env.instrument_id(6), 0, 5, 100, REASON_NONE, "buy 5", order);
    report(0, EXEC_CANCELLED, order);
    anomaly_count(earlier);
    report(0, EXEC_FILL, order, 2, 100);
    expect_anomalies(earlier, 1, "late fill");
    expect_position(1, 6, 2, "late fill reaches the position");
    expect_open(1, 0, 0, "late fill releases nothing");
  endtask

  // Fill for an order whose handle was given to another order on the same pair
  task fill_after_reuse();
    szp_txn first;
    szp_txn second;
    int earlier;
    new_order(0, 1, env.instrument_id(6), 0, 5, 100, REASON_NONE, "buy 5", first);
    report(0, EXEC_CANCELLED, first);
    use_fresh_handles();
    new_order(0, 1, env.instrument_id(6), 0, 4, 100, REASON_NONE, "order on the freed handle",
              second);
    expect_reuse(first, second);
    anomaly_count(earlier);
    report(0, EXEC_FILL, first, 2, 100);
    expect_anomalies(earlier, 1, "unattributed fill");
    expect_position(1, 6, 2, "fill reaches the pair it names");
    expect_open(1, 0, 400, "new order keeps its reservation");
    report(0, EXEC_FILL, second, 4, 100);
    expect_live(second, 0, "new order filled in full");
    expect_position(1, 6, 6, "both fills in the position");
  endtask

  // Fill one to three own slots after a quantity-raising replace
  task replace_fill_undecided();
    szp_txn order;
    szp_txn txn;
    order_rec_t rec;
    longint target;
    for (int slots = 1; slots <= 3; slots++) begin
      new_order(0, 2, env.instrument_id(slots), 0, 1, 100, REASON_NONE, "buy 1", order);
      report(0, EXEC_ACK, order);
      rec = replace_of(0, order, 2, 100);
      target = env.cycle + 40;
      order_at(0, rec, target);
      env.send_report(0, env.report_for(0, EXEC_FILL, order, 1, 100), 0,
                      target + slots * env.num_sessions);
      decision_of(0, rec, REASON_NONE, $sformatf("replace %0d slots ahead of the fill", slots),
                  txn);
      env.wait_quiet(4);
      expect_live(order, 1, "filled with the raise pending");
      expect_open(2, 0, 100, "filled with the raise pending");
      report(0, EXEC_REPLACED, order);
      expect_open(2, 0, 100, "raise applied");
      report(0, EXEC_FILL, order, 1, 100);
      expect_live(order, 0, "second fill");
      expect_open(2, 0, 0, "second fill");
    end
  endtask

  // Write the staging data registers, leaving the command for later
  task preload(szp_instrument_entry entry);
    logic [LIMIT_ENTRY_W-1:0] bits = entry.pack();
    env.write(REG_STAGE_TABLE, 32'(TABLE_INSTRUMENT));
    env.write(REG_STAGE_INDEX, 32'd0);
    for (int word = 0; word < LIMIT_ENTRY_W / 32; word++) begin
      env.write(REG_STAGE_DATA + 16'(4 * word), bits[32*word+:32]);
    end
  endtask

  task finish_staging(szp_instrument_entry entry, longint data_cycle);
    logic [31:0] status;
    do env.read(REG_STAGE_STATUS, status); while (status[0]);
    if (status[7:4] != 0) szp_tb_log::error($sformatf("staging error %0d", status[7:4]));
    env.model.stage(TABLE_INSTRUMENT, 0, entry.pack(), data_cycle);
  endtask

  // Staging write between a commit and its boundary, or just after the boundary
  task staging_near_boundary(bit after_boundary);
    szp_instrument_entry open = env.open_instrument();
    szp_instrument_entry middle = env.open_instrument();
    szp_instrument_entry tight = env.open_instrument();
    order_rec_t records[$];
    szp_txn txn;
    longint start;
    longint commit_cycle;
    longint stage_cycle;
    logic [31:0] status;
    int offsets[int];
    middle.max_quantity = after_boundary ? 1_000_000 : 500;
    tight.max_quantity = 50;
    for (int round = 0; round < 4; round++) begin
      env.stage_instrument(0, middle);
      preload(tight);

      // Records complete on every session from the commit to well past its boundary
      start = env.cycle + 20;
      records.delete();
      for (int index = 0; index < 12; index++) begin
        int session = index % env.num_sessions;
        longint done = start + round + session + (index / env.num_sessions) * SPACING;
        records.push_back(new_with(session, 64'h5000 + u64_t'(16 * round + index), 3, 0, index % 2,
                                   100));
        order_at(session, records[index], done);
      end
      env.wait_until(start - 2);
      env.commit(commit_cycle);
      if (after_boundary) env.wait_until(commit_cycle + COMMIT_LAG - 1);
      env.axil.write(REG_STAGE_CMD, 32'd1, stage_cycle);
      env.read(REG_STAGE_STATUS, status);
      if (!status[0]) szp_tb_log::error("staging write near a commit is not held");
      offsets[int'(stage_cycle - commit_cycle)]++;
      finish_staging(tight, stage_cycle);
      if (env.cycle < commit_cycle + COMMIT_LAG + STAGE_HOLD) begin
        szp_tb_log::error($sformatf("staging written %0d cycles after the commit",
                                    env.cycle - commit_cycle));
      end
      foreach (records[index]) begin
        int session = index % env.num_sessions;
        env.wait_decision(session, records[index].seq_num, txn);
        expect_reason(txn, REASON_NONE, $sformatf("record ending %0d cycles after the commit",
                                                  txn == null ? 0 : txn.done_cycle - commit_cycle));
        if (txn != null) offsets[1000+int'(txn.done_cycle-commit_cycle)]++;
      end
      step($sformatf("round %0d: commit at %0d, staging command %0d cycles later, done at %0d",
                     round, commit_cycle, stage_cycle - commit_cycle, env.cycle));
      env.commit_and_settle();
      new_order(0, 3, env.instrument_id(0), 0, 100, 1000, REASON_MAX_QUANTITY,
                "staged entry in force after the next commit", txn);
      env.stage_instrument(0, open);
      env.commit_and_settle();
    end
    if (after_boundary) begin
      expect_reached(offsets.exists(1000 + COMMIT_LAG - 1), "record ending one cycle before the boundary");
      expect_reached(offsets.exists(int'(COMMIT_LAG)) || offsets.exists(int'(COMMIT_LAG) + 1),
                     "staging command at the boundary");
    end else begin
      int early = 0;
      foreach (offsets[offset]) if (offset > 0 && offset < COMMIT_LAG) early++;
      expect_reached(early > 0, "staging command between the commit and its boundary");
    end
  endtask

  task run();
    venue_off();
    bring_up(8, 8);
    step($sformatf("counterexample %s", scenario));
    case (scenario)
      "model_fill_during_replace": fill_during_replace();
      "model_cancel_rejected_after_fill": refused_after_fill(0);
      "model_replace_rejected_after_fill": refused_after_fill(1);
      "model_fill_overtakes_replaced": fill_overtakes_replaced();
      "model_generation_alias": generation_alias();
      "model_answer_after_venue_cancel": answer_after_venue_cancel();
      "model_answer_after_reuse": answer_after_reuse();
      "model_fill_after_cancel": fill_after_cancel();
      "model_fill_after_reuse": fill_after_reuse();
      "model_replace_fill_undecided": replace_fill_undecided();
      "model_stage_before_boundary": staging_near_boundary(0);
      "model_hold_after_boundary": staging_near_boundary(1);
      default: szp_tb_log::error($sformatf("no counterexample %s", scenario));
    endcase
    env.finish_checks();
  endtask
endclass
