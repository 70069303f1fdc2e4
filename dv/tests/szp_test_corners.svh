// Races between orders and execution reports

// Helpers for records that must share a slot
virtual class szp_test_slots extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // Complete a report and an order in the given cycles, then return the order's decision
  task pair(exec_rec_t report_rec, order_rec_t order_rec, longint report_done, longint order_done,
            output szp_txn txn);
    env.decided[0].delete(order_rec.seq_num);
    env.send_report(0, report_rec, 0, report_done);
    env.send_order(0, order_rec, 0, order_done);
    env.wait_decision(0, order_rec.seq_num, txn);
    env.wait_quiet(4);
  endtask

  // Complete both in one cycle, so that they share a slot
  task same_slot(exec_rec_t report_rec, order_rec_t order_rec, output szp_txn txn);
    longint done = env.cycle + 30;
    pair(report_rec, order_rec, done, done, txn);
    if (txn != null && env.last_report[0] != null) begin
      expect_reached(env.last_report[0].slot == txn.slot, "report and order in one slot");
    end
  endtask
endclass

// A quantity-raising replace in the same slot as a fill of the same order
class szp_test_replace_fill_same_slot extends szp_test_slots;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    szp_txn order;
    szp_txn txn;
    longint big = unlimited();
    venue_off();
    bring_up(8, 8);
    limit_account(1, 115_000, big, big, big, big);
    env.commit_and_settle();

    step("raise with a partial fill in the same slot");
    new_order(0, 0, env.instrument_id(0), 0, 100, 1000, REASON_NONE, "order", order);
    report(0, EXEC_ACK, order);
    same_slot(env.report_for(0, EXEC_PARTIAL_FILL, order, 40, 1000), replace_of(0, order, 150, 1000
              ), txn);
    expect_reason(txn, REASON_NONE, "raising replace with a fill");
    report(0, EXEC_REPLACED, order);
    report(0, EXEC_FILL, order, 110, 1000);

    step("raise that fits only after the fill");
    new_order(0, 1, env.instrument_id(0), 0, 100, 1000, REASON_NONE, "order under a tight limit",
              order);
    same_slot(env.report_for(0, EXEC_PARTIAL_FILL, order, 60, 1000), replace_of(0, order, 155, 1000
              ), txn);
    expect_reason(txn, REASON_NONE, "replace fits after the fill");
    report(0, EXEC_REPLACE_REJECTED, order);
    expect_order(0, replace_of(0, order, 200, 1000), REASON_OPEN_BUY_LIMIT, "raise past the limit",
                 txn);
    report(0, EXEC_FILL, order, 40, 1000);

    step("raise in the slot of the final fill");
    new_order(0, 0, env.instrument_id(1), 1, 100, 1000, REASON_NONE, "order", order);
    same_slot(env.report_for(0, EXEC_FILL, order, 100, 1000), replace_of(0, order, 150, 1000), txn);
    expect_reason(txn, REASON_UNKNOWN_ORDER, "replace after the final fill");

    step("raise in the slot before the fill");
    new_order(0, 0, env.instrument_id(2), 0, 100, 1000, REASON_NONE, "order", order);
    begin
      longint done = env.cycle + 30;
      pair(env.report_for(0, EXEC_FILL, order, 100, 1000), replace_of(0, order, 150, 1000),
           done + env.num_sessions, done, txn);
    end
    expect_reason(txn, REASON_NONE, "replace ahead of the fill");
    report(0, EXEC_REPLACED, order);
    report(0, EXEC_FILL, order, 50, 1000);
    env.finish_checks();
  endtask
endclass

// A fill racing a replace answer, in both orders
class szp_test_replace_fill_race extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    szp_txn order;
    szp_txn txn;
    venue_off();
    bring_up(8, 8);

    step("fill, then the replace is rejected");
    new_order(0, 0, env.instrument_id(0), 0, 100, 1000, REASON_NONE, "buy 100 at 1000", order);
    expect_order(0, replace_of(0, order, 100, 1200), REASON_NONE, "replace to 1200", txn);
    report(0, EXEC_FILL, order, 100, 1000);
    expect_order(0, replace_of(0, order, 100, 1100), REASON_REPLACE_PENDING, "order still open",
                 txn);
    report(0, EXEC_REPLACE_REJECTED, order);
    expect_order(0, cancel_of(0, order), REASON_UNKNOWN_ORDER, "order ended", txn);

    step("fill, then the replace is acknowledged");
    new_order(0, 0, env.instrument_id(0), 0, 100, 1000, REASON_NONE, "buy 100 at 1000", order);
    expect_order(0, replace_of(0, order, 100, 1200), REASON_NONE, "replace to 1200", txn);
    report(0, EXEC_FILL, order, 100, 1000);
    report(0, EXEC_REPLACED, order);
    expect_order(0, cancel_of(0, order), REASON_UNKNOWN_ORDER, "order ended", txn);

    step("raising replace acknowledged after a full fill of the old terms");
    new_order(0, 1, env.instrument_id(1), 1, 100, 1000, REASON_NONE, "sell 100 at 1000", order);
    expect_order(0, replace_of(0, order, 150, 1000), REASON_NONE, "replace to 150", txn);
    report(0, EXEC_FILL, order, 100, 1000);
    report(0, EXEC_REPLACED, order);
    expect_order(0, replace_of(0, order, 120, 1000), REASON_NONE, "order lives on with 50", txn);
    report(0, EXEC_REPLACED, order);
    report(0, EXEC_FILL, order, 20, 1000);

    step("replace rejected before the fill");
    new_order(0, 1, env.instrument_id(2), 0, 100, 1000, REASON_NONE, "buy 100 at 1000", order);
    expect_order(0, replace_of(0, order, 150, 1200), REASON_NONE, "replace", txn);
    report(0, EXEC_REPLACE_REJECTED, order);
    report(0, EXEC_PARTIAL_FILL, order, 60, 1000);
    expect_order(0, replace_of(0, order, 80, 900), REASON_NONE, "second replace", txn);
    report(0, EXEC_PARTIAL_FILL, order, 30, 1000);
    report(0, EXEC_REPLACED, order);
    report(0, EXEC_FILL, order, 10, 900);
    expect_order(0, cancel_of(0, order), REASON_UNKNOWN_ORDER, "order ended", txn);

    step("cancel and replace pending when the fill lands");
    new_order(0, 2, env.instrument_id(3), 0, 100, 1000, REASON_NONE, "buy", order);
    expect_order(0, replace_of(0, order, 200, 1000), REASON_NONE, "replace", txn);
    expect_order(0, cancel_of(0, order), REASON_NONE, "cancel", txn);
    report(0, EXEC_FILL, order, 100, 1000);
    report(0, EXEC_REPLACE_REJECTED, order);
    report(0, EXEC_CANCEL_REJECTED, order);
    expect_order(0, cancel_of(0, order), REASON_UNKNOWN_ORDER, "order ended", txn);

    step("repeated replaces on one order");
    new_order(0, 3, env.instrument_id(4), 1, 1000, 500, REASON_NONE, "order", order);
    for (int round = 0; round < 24; round++) begin
      expect_order(0, replace_of(0, order, 1000 + 10 * round, 500 + 100 * (round % 5)), REASON_NONE,
                   "replace", txn);
      report(0, round % 3 == 2 ? EXEC_REPLACE_REJECTED : EXEC_REPLACED, order);
      if (round % 4 == 1) report(0, EXEC_PARTIAL_FILL, order, 7, 500);
    end
    expect_order(0, cancel_of(0, order), REASON_NONE, "cancel", txn);
    report(0, EXEC_CANCELLED, order);
    env.finish_checks();
  endtask
endclass

// A fill after a cancel, with and without the handle reused in between
class szp_test_fill_after_cancel extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    szp_txn order;
    szp_txn reused;
    szp_txn txn;
    exec_rec_t rec;
    u64_t coid;
    int fillers;
    venue_off();
    bring_up(8, 8);

    step("fill after the cancel is acknowledged");
    new_order(0, 0, env.instrument_id(0), 0, 100, 1000, REASON_NONE, "order", order);
    expect_order(0, cancel_of(0, order), REASON_NONE, "cancel", txn);
    report(0, EXEC_CANCELLED, order);
    report(0, EXEC_FILL, order, 30, 1000);

    step("fill between the cancel and its acknowledgement");
    new_order(0, 0, env.instrument_id(1), 1, 100, 1000, REASON_NONE, "order", order);
    expect_order(0, cancel_of(0, order), REASON_NONE, "cancel", txn);
    report(0, EXEC_PARTIAL_FILL, order, 30, 1000);
    report(0, EXEC_CANCELLED, order);
    report(0, EXEC_FILL, order, 70, 1000);

    // Spread the fill over every session, because one session's s_ord takes six cycles an order
    step("fill every handle but one");
    fillers = env.num_handles - env.model.live_count - 1;
    for (int index = 0; index < fillers; index++) begin
      int session = index % env.num_sessions;
      env.clients[session].send(env.clients[session].new_order(
                                1 + index % 4, env.instrument_id(2 + index % 4), index % 2, 1, 100,
                                coid));
      if (index % 1024 == 1023) step($sformatf("%0d orders sent", index + 1));
    end
    env.wait_quiet();
    new_order(0, 5, env.instrument_id(6), 0, 100, 1000, REASON_NONE, "last free handle", order);
    expect_reached(env.model.live_count == env.num_handles, "every handle live");
    new_order(0, 5, env.instrument_id(6), 0, 1, 1000, REASON_CAPACITY_ORDERS, "no free handle",
              txn);

    step("cancel, reuse the handle, then the late fill");
    expect_order(0, cancel_of(0, order), REASON_NONE, "cancel", txn);
    report(0, EXEC_CANCELLED, order);
    new_order(0, 6, env.instrument_id(7), 1, 50, 1000, REASON_NONE, "reuses the handle", reused);
    expect_reached(reused != null && reused.order().handle == order.order().handle,
                   "handle reused");
    report(0, EXEC_FILL, order, 40, 1000);

    step("stale report whose generation matches the new order");
    rec = env.report_for(0, EXEC_FILL, order, 5, 1000);
    rec.generation = reused.order().generation;
    send_exec(0, rec);
    report(0, EXEC_PARTIAL_FILL, reused, 20, 1000);
    report(0, EXEC_CANCELLED, reused);
    env.finish_checks();
  endtask
endclass

// A fill and a new order of one account in one slot, for each account limit
class szp_test_same_slot_fill_limits extends szp_test_slots;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // Rest an order, then put a fill of it and a new order into one slot
  task case_run(string what, int account, int side, longint fill_quantity, longint fill_price,
                logic [7:0] report_type, longint quantity, int reason, bit later = 0);
    szp_txn resting;
    szp_txn txn;
    u64_t coid;
    order_rec_t rec;
    longint done;
    new_order(0, account, env.instrument_id(0), side, 100, 1000, REASON_NONE, "resting", resting);
    rec  = env.clients[0].new_order(account, env.instrument_id(1), side, quantity, 1000, coid);
    done = env.cycle + 30;
    pair(env.report_for(0, report_type, resting, fill_quantity, fill_price), rec,
         later ? done + env.num_sessions : done, done, txn);
    if (!later && txn != null) expect_reached(env.last_report[0].slot == txn.slot, "same slot");
    expect_reason(txn, reason, what);
  endtask

  task run();
    longint big = unlimited();
    venue_off();
    bring_up(8, 8);
    limit_account(8, 120_000, big, big, big, big);
    limit_account(9, big, big, 110_000, big, big);
    limit_account(10, big, big, 125_000, big, big);
    limit_account(11, big, big, big, big, 110_000);
    limit_account(12, big, 120_000, big, big, big);
    limit_account(13, big, big, big, 110_000, big);
    limit_account(14, 100_000, big, big, big, big);
    limit_account(15, 120_000, big, big, big, big);
    env.commit_and_settle();

    case_run("open buy freed by the fill", 8, 0, 40, 1000, EXEC_PARTIAL_FILL, 60, REASON_NONE);
    case_run("net long lowered by a cheap fill", 9, 0, 40, 500, EXEC_PARTIAL_FILL, 30, REASON_NONE);
    case_run("net long raised by a dear fill", 10, 0, 40, 1500, EXEC_PARTIAL_FILL, 10,
             REASON_NET_LONG_LIMIT);
    case_run("gross lowered by a cheap fill", 11, 0, 40, 500, EXEC_PARTIAL_FILL, 30, REASON_NONE);
    case_run("open sell freed by the fill", 12, 1, 40, 1000, EXEC_PARTIAL_FILL, 60, REASON_NONE);
    case_run("net short lowered by a cheap fill", 13, 1, 40, 500, EXEC_PARTIAL_FILL, 30,
             REASON_NONE);
    case_run("open buy freed by a cancel", 14, 0, 0, 0, EXEC_CANCELLED, 100, REASON_NONE);
    case_run("fill one slot later is not seen", 15, 0, 40, 1000, EXEC_PARTIAL_FILL, 60,
             REASON_OPEN_BUY_LIMIT, 1);
    env.finish_checks();
  endtask
endclass
