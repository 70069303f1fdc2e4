// Rate bucket tests

virtual class szp_test_rate_base extends szp_test;
  localparam longint TICK_CYCLES = longint'(1) << RATE_TICK_SHIFT;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // Stage the session entry with its four rate fields
  task set_session_rates(int session, int message_refill, int message_burst, int order_refill,
                         int order_burst);
    logic [LIMIT_ENTRY_W-1:0] value = '0;
    value[15:0]  = 16'(message_refill);
    value[31:16] = 16'(message_burst);
    value[47:32] = 16'(order_refill);
    value[63:48] = 16'(order_burst);
    env.stage_checked(TABLE_SESSION, session, value);
  endtask

  // Stage the global entry, which every account shares
  task set_account_rates(int message_refill, int message_burst, int order_refill,
                         int order_burst);
    logic [LIMIT_ENTRY_W-1:0] value = '0;
    value[47:32] = 16'(message_refill);
    value[63:48] = 16'(message_burst);
    value[79:64] = 16'(order_refill);
    value[95:80] = 16'(order_burst);
    env.stage_checked(TABLE_GLOBAL, 0, value);
  endtask

  function order_rec_t buy(int session, int account, longint price = 1000);
    u64_t coid;
    return env.clients[session].new_order(account, env.instrument_id(0), SIDE_BUY, 10, price, coid);
  endfunction

  task send(int session, int account, int reason, string what, output szp_txn txn,
            input longint price = 1000);
    expect_order(session, buy(session, account, price), reason, what, txn);
  endtask

  task wait_ticks(int ticks);
    env.wait_cycles(ticks * int'(TICK_CYCLES));
  endtask

  function int rejects(int reason);
    return env.model.reason_count.exists(reason) ? env.model.reason_count[reason] : 0;
  endfunction

  function bit accepted(szp_txn txn);
    return txn != null && !txn.on_reject_port;
  endfunction

  function int reason_of(szp_txn txn);
    order_rec_t out;
    if (txn == null) return -1;
    out = txn.out_image;
    return txn.on_reject_port ? int'(out.reason) : REASON_NONE;
  endfunction
endclass

// Each of the four buckets rejects and recovers
class szp_test_rate_limits extends szp_test_rate_base;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    szp_txn first;
    szp_txn second;
    szp_txn txn;
    venue_off();
    bring_up(8, 8);

    step("session message bucket: burst 3, one token per 16 ticks");
    set_session_rates(0, 4096, 3, 0, 0);
    env.commit_and_settle();
    send(0, 1, REASON_NONE, "first message", first);
    expect_order(0, cancel_of(0, first), REASON_NONE, "cancel takes a message token", txn);
    send(0, 1, REASON_NONE, "third message", second);
    send(0, 1, REASON_SESSION_MSG_RATE, "fourth message", txn);
    expect_order(0, cancel_of(0, second), REASON_SESSION_MSG_RATE, "cancel without a token", txn);

    step("session message bucket recovers");
    wait_ticks(17);
    send(0, 2, REASON_NONE, "message after the refill", txn);
    send(0, 2, REASON_SESSION_MSG_RATE, "next message", txn);

    step("refill 0 is a fixed allowance");
    set_session_rates(0, 0, 2, 0, 0);
    env.commit_and_settle();
    send(0, 1, REASON_NONE, "first of two", txn);
    send(0, 1, REASON_NONE, "second of two", txn);
    send(0, 1, REASON_SESSION_MSG_RATE, "allowance used", txn);
    wait_ticks(20);
    send(0, 1, REASON_SESSION_MSG_RATE, "no refill with refill 0", txn);

    step("a commit of the same setting keeps the level");
    set_session_rates(0, 0, 2, 0, 0);
    env.commit_and_settle();
    send(0, 1, REASON_SESSION_MSG_RATE, "same setting, same level", txn);

    step("a new setting fills the bucket");
    set_session_rates(0, 0, 3, 0, 0);
    env.commit_and_settle();
    send(0, 1, REASON_NONE, "full at the new burst", txn);

    step("account message bucket: burst 2, one token per 16 ticks");
    set_session_rates(0, 0, 0, 0, 0);
    set_account_rates(4096, 2, 0, 0);
    env.commit_and_settle();
    send(0, 1, REASON_NONE, "account 1 first", txn);
    send(0, 1, REASON_NONE, "account 1 second", txn);
    send(0, 1, REASON_ACCOUNT_MSG_RATE, "account 1 third", txn);
    send(0, 2, REASON_NONE, "account 2 has its own bucket", txn);
    send(0, 3, REASON_TICK_SIZE, "a reject still takes the token", txn, 1050);
    send(0, 3, REASON_NONE, "account 3 second", txn);
    send(0, 3, REASON_ACCOUNT_MSG_RATE, "account 3 third", txn);
    send(0, int'(env.num_accounts) + 5, REASON_UNKNOWN_ACCOUNT, "account out of range", txn);

    step("account message bucket recovers");
    wait_ticks(17);
    send(0, 1, REASON_NONE, "account 1 after the refill", txn);
    send(0, 1, REASON_ACCOUNT_MSG_RATE, "account 1 again", txn);

    step("session order bucket: burst 2");
    set_account_rates(0, 0, 0, 0);
    set_session_rates(0, 0, 0, 4096, 2);
    env.commit_and_settle();
    send(0, 1, REASON_TICK_SIZE, "a rejected order takes no order token", txn, 1050);
    send(0, 1, REASON_NONE, "first order", first);
    send(0, 1, REASON_NONE, "second order", second);
    send(0, 1, REASON_SESSION_ORDER_RATE, "third order", txn);
    expect_order(0, cancel_of(0, first), REASON_NONE, "a cancel needs no order token", txn);
    expect_order(0, replace_of(0, second, 20, 1000), REASON_SESSION_ORDER_RATE,
                 "a replace needs an order token", txn);

    step("session order bucket recovers");
    wait_ticks(17);
    expect_order(0, replace_of(0, second, 20, 1000), REASON_NONE, "replace after the refill", txn);
    send(0, 1, REASON_SESSION_ORDER_RATE, "order after the replace", txn);

    step("account order bucket: burst 1");
    set_session_rates(0, 0, 0, 0, 0);
    set_account_rates(0, 0, 4096, 1);
    env.commit_and_settle();
    send(0, 4, REASON_NONE, "account 4 first", txn);
    send(0, 4, REASON_ACCOUNT_ORDER_RATE, "account 4 second", txn);
    send(0, 5, REASON_NONE, "account 5 has its own bucket", txn);

    step("account order bucket recovers");
    wait_ticks(17);
    send(0, 4, REASON_NONE, "account 4 after the refill", txn);
    send(0, 4, REASON_ACCOUNT_ORDER_RATE, "account 4 again", txn);

    step("burst 0 disables every bucket");
    set_account_rates(0, 0, 0, 0);
    env.commit_and_settle();
    for (int k = 0; k < 6; k++) send(0, 4, REASON_NONE, "disabled bucket", txn);
    env.finish_checks();
  endtask
endclass

// A refill across the 12-bit tick wrap, and an account idle for longer than a wrap
class szp_test_rate_refill_wrap extends szp_test_rate_base;
  localparam longint WRAP_CYCLES = 4096 * TICK_CYCLES;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    szp_txn txn;
    longint idle_tick;
    int accepts_after = 0;
    int rejects_after = 0;
    venue_off();
    bring_up(8, 8);

    step("account message bucket: burst 3, one token per 8 ticks");
    set_account_rates(8192, 3, 0, 0);
    env.commit_and_settle();
    send(0, 2, REASON_NONE, "account 2 first", txn);
    send(0, 2, REASON_NONE, "account 2 second", txn);
    send(0, 2, REASON_NONE, "account 2 third", txn);
    send(0, 2, REASON_ACCOUNT_MSG_RATE, "account 2 empty", txn);
    idle_tick = txn.slot >>> RATE_TICK_SHIFT;

    step("account 1 sends every half tick across the wrap");
    env.wait_until(WRAP_CYCLES - 24 * TICK_CYCLES);
    while (env.cycle < WRAP_CYCLES + 40 * TICK_CYCLES) begin
      env.order(1 % env.num_sessions, buy(1 % env.num_sessions, 1), txn);
      if (txn != null && txn.slot >= WRAP_CYCLES) begin
        if (accepted(txn)) accepts_after++;
        else if (reason_of(txn) == REASON_ACCOUNT_MSG_RATE) rejects_after++;
      end
      env.wait_until(env.cycle + TICK_CYCLES / 2 - 30);
    end
    $display("after the wrap: %0d accepted, %0d rate rejects", accepts_after, rejects_after);
    expect_reached(accepts_after >= 3 && rejects_after >= 3, "refills after the wrap");

    step("account 2 returns after more than one wrap");
    env.wait_until((idle_tick + 4096 + 2) * TICK_CYCLES);
    send(0, 2, REASON_NONE, "full after the idle time", txn);
    send(0, 2, REASON_NONE, "second", txn);
    send(0, 2, REASON_NONE, "third", txn);
    send(0, 2, REASON_ACCOUNT_MSG_RATE, "never beyond full", txn);
    env.finish_checks();
  endtask
endclass

// One account on every session in consecutive slots at the bucket's edge
class szp_test_rate_four_sessions extends szp_test_rate_base;
  localparam longint OFFSET = 40;
  int lead;
  order_rec_t records[4];
  szp_txn txns[4];

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // Done cycle at a fixed place in a tick, so that the slot order repeats
  function longint aligned(longint offset = OFFSET);
    return (env.cycle / TICK_CYCLES + 2) * TICK_CYCLES + offset;
  endfunction

  function int session_at(int rank);
    return (lead + rank) % 4;
  endfunction

  // Complete one record per session in the same cycle, so their slots follow each other
  task send_round(longint done);
    foreach (records[session]) begin
      env.decided[session].delete(records[session].seq_num);
      env.send_order(session, records[session], 0, done);
    end
    foreach (records[session]) env.wait_decision(session, records[session].seq_num, txns[session]);
    env.wait_quiet(4);
  endtask

  // Expectations are listed in slot order
  task check_round(int expected[4], string what);
    for (int rank = 0; rank < 4; rank++) begin
      expect_reason(txns[session_at(rank)], expected[rank],
                    $sformatf("%s, slot %0d of the round", what, rank));
    end
  endtask

  task run();
    longint first_slot;
    int accepts;
    venue_off();
    bring_up(8, 8);
    if (env.num_sessions != 4) begin
      szp_tb_log::error("the test needs four sessions");
      return;
    end
    limit_account(6, 50000, unlimited(), unlimited(), unlimited(), unlimited());

    step("account order burst 6, message burst 9");
    set_account_rates(1024, 9, 1024, 6);
    env.commit_and_settle();
    foreach (records[session]) records[session] = buy(session, 1);
    send_round(aligned());
    first_slot = -1;
    foreach (txns[session]) begin
      if (txns[session] != null && (first_slot < 0 || txns[session].slot < first_slot)) begin
        first_slot = txns[session].slot;
        lead = session;
      end
    end
    for (int rank = 1; rank < 4; rank++) begin
      expect_reached(txns[session_at(rank)] != null &&
                     txns[session_at(rank)].slot == first_slot + rank, "consecutive slots");
    end
    check_round('{0, 0, 0, 0}, "four tokens of six");

    step("a static reject in the slot ahead leaves its order token");
    records[session_at(0)] = buy(session_at(0), 1, 1050);
    for (int rank = 1; rank < 4; rank++) records[session_at(rank)] = buy(session_at(rank), 1);
    send_round(aligned());
    check_round('{REASON_TICK_SIZE, 0, 0, REASON_ACCOUNT_ORDER_RATE}, "last two tokens");

    step("message tokens run out");
    foreach (records[session]) records[session] = buy(session, 1);
    send_round(aligned());
    check_round('{REASON_ACCOUNT_ORDER_RATE, REASON_ACCOUNT_MSG_RATE,
                        REASON_ACCOUNT_MSG_RATE, REASON_ACCOUNT_MSG_RATE}, "one message token");

    step("an exposure reject in the slot ahead leaves its order token");
    set_account_rates(0, 0, 0, 1);
    env.commit_and_settle();
    foreach (records[session]) records[session] = buy(session, 6);
    records[session_at(0)].quantity = 1000;
    send_round(aligned());
    check_round('{REASON_OPEN_BUY_LIMIT, 0, REASON_ACCOUNT_ORDER_RATE,
                        REASON_ACCOUNT_ORDER_RATE}, "exposure reject ahead");

    step("half a token a tick, drained within one tick");
    set_account_rates(0, 0, 32768, 1);
    env.commit_and_settle();
    foreach (records[session]) records[session] = buy(session, 3);
    send_round(aligned());
    check_round('{0, REASON_ACCOUNT_ORDER_RATE, REASON_ACCOUNT_ORDER_RATE,
                        REASON_ACCOUNT_ORDER_RATE}, "drain");

    step("the next round straddles the second tick boundary");
    first_slot = txns[session_at(0)] != null ? txns[session_at(0)].slot : env.cycle;
    foreach (records[session]) records[session] = buy(session, 3);
    send_round((first_slot / TICK_CYCLES + 2) * TICK_CYCLES - 3);
    accepts = 0;
    foreach (txns[session]) begin
      if (txns[session] == null) continue;
      if (accepted(txns[session])) accepts++;
      $display("session %0d slot %0d tick %0d reason %0d", session, txns[session].slot,
               txns[session].slot / TICK_CYCLES, reason_of(txns[session]));
    end
    expect_reached(accepts == 1, "exactly one order takes the refilled token");
    env.finish_checks();
  endtask
endclass

// Rate settings changed by commits while records are in flight
class szp_test_rate_commit extends szp_test_rate_base;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    longint data_cycle;
    int records = 0;
    venue_off();
    bring_up(8, 8);

    step("message bursts on every session and account");
    for (int session = 0; session < env.num_sessions; session++)
      set_session_rates(session, 8192, 6, 4096, 3);
    set_account_rates(16384, 2, 8192, 3);
    env.commit_and_settle();

    for (int round = 0; round < 4; round++) begin
      step($sformatf("round %0d: back-to-back orders with a commit in the middle", round));
      for (int session = 0; session < env.num_sessions; session++)
        set_session_rates(session, 8192 >> round, 6 + round, 4096, 3 - round % 2);
      set_account_rates(16384 >> round, 2 + round % 2, 8192, 1 + round % 2);
      for (int k = 0; k < 12; k++) begin
        for (int session = 0; session < env.num_sessions; session++) begin
          env.send_order(session, buy(session, (k + session) % 3, k % 5 == 4 ? 1050 : 1000));
          records++;
        end
      end
      env.wait_cycles(30 + 7 * round);
      env.commit(data_cycle);
      env.wait_quiet(40);
      wait_ticks(4);
    end

    $display("%0d records, rate rejects: session message %0d, account message %0d, order %0d",
             records, rejects(REASON_SESSION_MSG_RATE),
             rejects(REASON_ACCOUNT_MSG_RATE),
             rejects(REASON_SESSION_ORDER_RATE) +
             rejects(REASON_ACCOUNT_ORDER_RATE));
    expect_reached(rejects(REASON_SESSION_MSG_RATE) > 0 &&
                   rejects(REASON_ACCOUNT_MSG_RATE) > 0 &&
                   rejects(REASON_SESSION_ORDER_RATE) +
                   rejects(REASON_ACCOUNT_ORDER_RATE) > 0,
                   "rate rejects around the commits");
    env.finish_checks();
  endtask
endclass
