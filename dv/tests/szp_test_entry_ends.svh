// Entry freed at an end and taken again

// An entry whose net notional sits at 2^103-1 is freed by a sell fill, and a buy fill of the same
// pair follows a few slots later, once with a sell order of the account on the pair in its slot.
// Each case runs on its own account, with one extreme sell on a second pair ahead of the buys so
// that NET stays off its end.
class szp_test_entry_end_freed extends szp_test_ledger_readback;
  localparam int BUY_FILLS = 257;

  // Pair at the end and the pair that holds NET back
  u64_t pinned;
  u64_t offset;

  szp_txn seen_reports[$];

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // Unattributed fill on a chosen session, completing at done_cycle when it is not negative
  function void fill_on(int session, int account, u64_t instrument, int side, longint quantity,
                        longint price, longint done_cycle = -1);
    exec_rec_t rec = szp_tb_records::report(EXEC_PARTIAL_FILL, session,
                                            env.venues[session].next_seq++, 64'hFFFF_0000,
                                            account, instrument, side, NO_HANDLE, 0, quantity,
                                            price);
    env.send_report(session, rec, 0, done_cycle);
  endfunction

  // Spread untimed fills over the sessions
  task bulk_fills(int account, u64_t instrument, int side, int count, longint price);
    for (int fill = 0; fill < count; fill++) begin
      fill_on(fill % env.num_sessions, account, instrument, side, QTY_MAX, price);
    end
    env.wait_quiet();
  endtask

  function longint slot_from(int session, longint lead);
    longint slot = env.cycle + lead;
    while (slot % env.num_sessions != session) slot++;
    return slot;
  endfunction

  // Collect the reports that complete until the expected number is in
  task watch_reports(int count);
    szp_txn last[MAX_SESSIONS];
    longint start = env.cycle;
    seen_reports.delete();
    for (int session = 0; session < env.num_sessions; session++) last[session] = env.last_report[session];
    while (seen_reports.size() < count && env.cycle - start < 400) begin
      env.wait_cycles(1);
      for (int session = 0; session < env.num_sessions; session++) begin
        if (env.last_report[session] != last[session]) begin
          last[session] = env.last_report[session];
          seen_reports.push_back(last[session]);
        end
      end
    end
  endtask

  function void expect_slot(szp_txn txn, longint slot, string what);
    if (txn == null) begin
      szp_tb_log::error($sformatf("%s never completed", what));
    end else if (txn.slot != slot) begin
      szp_tb_log::error($sformatf("%s took slot %0d (done at %0d), expected slot %0d", what,
                                  txn.slot, txn.done_cycle, slot));
    end
  endfunction

  // Pin the pair, free it in slot k of one session and fill it again gap slots later
  task free_and_take(int account, int session, int gap, bit with_order);
    wide_t extreme = extreme_notional();
    wide_t quantity = wide_t'(QTY_MAX);
    wide_t net_before = wide_t'(BUY_FILLS - 1) * (extreme - quantity);
    wide_t net_after = net_before - quantity + 1;
    longint sell_slot;
    longint buy_slot;
    int buy_session;
    order_rec_t rec;
    u64_t coid;
    szp_txn decision;
    szp_txn sell_txn;
    szp_txn buy_txn;
    string what = $sformatf("account %0d, session %0d, %0d slots", account, session, gap);

    if (with_order) what = {what, " with a sell order"};

    step($sformatf("%s: an extreme sell on the offset pair", what));
    fill_on(0, account, offset, 1, QTY_MAX, PRICE_MAX);
    env.wait_quiet();

    step($sformatf("%s: %0d extreme buys pin the entry net at 2^103-1", what, BUY_FILLS));
    bulk_fills(account, pinned, 0, BUY_FILLS, PRICE_MAX);
    expect_pair(account, pinned, 1, wide_t'(BUY_FILLS) * quantity, 0, 0, NET_HIGH,
                {what, ", pinned"});
    expect_account(account, 0, 0, wide_t'(BUY_FILLS - 1) * extreme, extreme + NET_HIGH,
                   {what, ", pinned"});

    step($sformatf("%s: sells at a price of 1 leave one fill of the position", what));
    bulk_fills(account, pinned, 1, BUY_FILLS - 1, 1);
    expect_pair(account, pinned, 1, quantity, 0, 0, NET_HIGH, {what, ", one fill left"});
    expect_account(account, 0, 0, net_before, extreme + NET_HIGH, {what, ", one fill left"});

    // Place the closing sell in slot k of its session and the buy of 1 at 1 gap slots later
    step($sformatf("%s: last sell frees the entry, a buy of 1 at 1 follows", what));
    sell_slot = slot_from(session, 40);
    buy_slot = sell_slot + gap;
    buy_session = int'(buy_slot % env.num_sessions);
    fill_on(session, account, pinned, 1, QTY_MAX, 1, sell_slot - 1);
    fill_on(buy_session, account, pinned, 0, 1, 1, buy_slot - 1);
    if (with_order) begin
      rec = env.clients[buy_session].new_order(account, pinned, 1, 1, 1, coid);
      env.decided[buy_session].delete(rec.seq_num);
      env.clients[buy_session].send(rec, 0, buy_slot - 1);
    end
    watch_reports(2);
    sell_txn = seen_reports.size() > 0 ? seen_reports[0] : null;
    buy_txn = seen_reports.size() > 1 ? seen_reports[1] : null;
    expect_slot(sell_txn, sell_slot, {what, ", closing sell"});
    expect_slot(buy_txn, buy_slot, {what, ", buy of 1"});

    // The report of the slot goes first, so the sell order finds P at 1 and reduces it
    if (with_order) begin
      env.wait_decision(buy_session, rec.seq_num, decision);
      expect_reason(decision, REASON_NONE, {what, ", sell order beside the buy fill"});
      expect_slot(decision, buy_slot, {what, ", sell order"});
    end
    env.wait_quiet();

    step($sformatf("%s: entry taken again from zero", what));
    expect_pair(account, pinned, 1, 1, 0, wide_t'(with_order), 1, {what, ", taken again"});
    expect_pair(account, offset, 1, -quantity, 0, 0, -extreme, {what, ", offset pair"});
    expect_account(account, 0, wide_t'(with_order), net_after, extreme + 1,
                   {what, ", taken again"});
  endtask

  task run();
    szp_instrument_entry entry;
    int first_gap = env.num_sessions > 1 ? 1 : int'(SPACING);
    int flagged;
    pinned = env.instrument_id(0);
    offset = env.instrument_id(1);
    venue_off();
    bring_up(4, 2);
    env.audit_sink_ready = 1;

    // A max_short of 0 rejects a sell on the pinned pair unless it reduces P
    step("accounts 0 to 3 wide, instruments with a tick of 1");
    for (int account = 0; account < 4; account++) env.stage_account(account, wide_account());
    entry = wide_instrument();
    entry.max_short = 0;
    env.stage_instrument(0, entry);
    env.stage_instrument(1, wide_instrument());
    env.commit_and_settle();

    free_and_take(0, 0, first_gap, 0);
    free_and_take(1, 1 % env.num_sessions, first_gap + 1, 0);
    free_and_take(2, 2 % env.num_sessions, first_gap + 2, 0);
    free_and_take(3, 3 % env.num_sessions, first_gap, 1);

    flagged = 4 * (2 * BUY_FILLS + 2);
    expect_anomalies(flagged, "unattributed fills");
    env.finish_checks();
  endtask
endclass
