// Gross limit with G near its end

// G sits within 2^96 of its end on two pairs whose positions are one fill from flat. A buy of 1
// at 1 on a third pair then shares its slot S with the fill that closes one pair, and the fill
// that closes the other takes slot S-1. Each account closes a different subset of the two.
class szp_test_gross_range extends szp_test_ledger_readback;
  localparam longint GROSS = 1_000_000;
  localparam int HIGH_FILLS = 256;
  localparam u64_t LONG_PAIR = 1007;
  localparam u64_t SHORT_PAIR = 1014;
  localparam u64_t FLAT_PAIR = 1021;
  localparam int ACCOUNTS = 4;

  // Net notional that the build-up leaves on each pair, by magnitude
  wide_t entry_net;

  int expected_forwarded;
  int expected_rejects;
  int forwarded;
  int gross_rejects;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // Fill that matches no order, on a chosen s_exe, completing at done_cycle when not negative
  function void fill_on(int session, int account, u64_t instrument, int side, longint quantity,
                        longint price, longint done_cycle = -1);
    exec_rec_t rec = szp_tb_records::report(EXEC_PARTIAL_FILL, session,
                                            env.venues[session].next_seq++, 64'hFFFF_0000,
                                            account, instrument, side, NO_HANDLE, 0, quantity,
                                            price);
    env.send_report(session, rec, 0, done_cycle);
  endfunction

  function szp_account_entry gross_account();
    szp_account_entry entry = wide_account();
    entry.gross = 96'(GROSS);
    return entry;
  endfunction

  function szp_instrument_entry untick_instrument();
    szp_instrument_entry entry = env.open_instrument(0);
    entry.max_quantity = '1;
    entry.max_notional = '1;
    entry.max_long = '1;
    entry.max_short = '1;
    return entry;
  endfunction

  // Spread the fills of every account over the four streams
  task build_up();
    int fill = 0;
    step($sformatf("%0d extreme buys on %0d and sells on %0d for accounts 0 to %0d", HIGH_FILLS,
                   LONG_PAIR, SHORT_PAIR, ACCOUNTS - 1));
    for (int round = 0; round < HIGH_FILLS; round++) begin
      for (int account = 0; account < ACCOUNTS; account++) begin
        fill_on(fill++ % env.num_sessions, account, LONG_PAIR, 0, QTY_MAX, PRICE_MAX);
        fill_on(fill++ % env.num_sessions, account, SHORT_PAIR, 1, QTY_MAX, PRICE_MAX);
      end
    end
    env.wait_quiet();

    step($sformatf("%0d fills at a price of 1 bring both positions back to one fill",
                   HIGH_FILLS - 1));
    for (int round = 0; round < HIGH_FILLS - 1; round++) begin
      for (int account = 0; account < ACCOUNTS; account++) begin
        fill_on(fill++ % env.num_sessions, account, LONG_PAIR, 1, QTY_MAX, 1);
        fill_on(fill++ % env.num_sessions, account, SHORT_PAIR, 0, QTY_MAX, 1);
      end
    end
    env.wait_quiet();

    step($sformatf("G of every account is 0x%0h, 0x%0h below its end", 2 * entry_net,
                   GROSS_HIGH - 2 * entry_net));
    for (int account = 0; account < ACCOUNTS; account++) begin
      expect_pair(account, LONG_PAIR, 1, QTY_MAX, 0, 0, entry_net, "long pair built");
      expect_pair(account, SHORT_PAIR, 1, -QTY_MAX, 0, 0, -entry_net, "short pair built");
      expect_account(account, 0, 0, 0, 2 * entry_net, "G near its end");
    end
  endtask

  function void expect_slot(szp_txn txn, szp_txn previous, longint slot, string what);
    if (txn == null || txn == previous) begin
      szp_tb_log::error($sformatf("%s never completed", what));
    end else if (txn.slot != slot) begin
      szp_tb_log::error($sformatf("%s took slot %0d (done at %0d), expected slot %0d", what,
                                  txn.slot, txn.done_cycle, slot));
    end
  endfunction

  // Close the long pair in slot S-1 and the short pair in slot S, each by a fill of q or of q-1
  task close_case(int account, bit ahead_frees, bit own_frees, string what);
    int ahead_session = env.num_sessions - 1;
    longint slot = env.cycle + 40;
    longint ahead_quantity = ahead_frees ? QTY_MAX : QTY_MAX - 1;
    longint own_quantity = own_frees ? QTY_MAX : QTY_MAX - 1;
    // Work out G after the slot by hand, beside the model's verdict
    wide_t long_left = entry_net - ahead_quantity;
    wide_t short_left = entry_net - own_quantity;
    wide_t gross_after = (ahead_frees ? 0 : long_left) + (own_frees ? 0 : short_left);
    int expected = gross_after + 1 > GROSS ? REASON_GROSS_LIMIT : REASON_NONE;
    bit accepted = expected == REASON_NONE;
    szp_txn ahead_before = env.last_report[ahead_session];
    szp_txn own_before = env.last_report[0];
    szp_txn decision;
    order_rec_t rec;
    order_rec_t out;
    u64_t coid;

    while (slot % env.num_sessions != 0) slot++;
    step($sformatf("%s: account %0d, order in slot %0d, expected reason %0d", what, account,
                   slot, expected));
    fill_on(ahead_session, account, LONG_PAIR, 1, ahead_quantity, 1, slot - 2);
    fill_on(0, account, SHORT_PAIR, 0, own_quantity, 1, slot - 1);
    rec = env.clients[0].new_order(account, FLAT_PAIR, 0, 1, 1, coid);
    env.decided[0].delete(rec.seq_num);
    env.clients[0].send(rec, 0, slot - 1);
    env.wait_decision(0, rec.seq_num, decision);
    env.wait_quiet();

    expect_slot(env.last_report[ahead_session], ahead_before, slot - 1, {what, ", fill ahead"});
    expect_slot(env.last_report[0], own_before, slot, {what, ", fill in the own slot"});
    expect_slot(decision, null, slot, {what, ", buy of 1 at 1"});
    expect_reason(decision, expected, {what, ", buy of 1 at 1"});
    if (decision != null) begin
      out = decision.out_image;
      if (!decision.on_reject_port) forwarded++;
      else if (out.reason == REASON_GROSS_LIMIT) gross_rejects++;
    end
    if (accepted) expected_forwarded++;
    else expected_rejects++;

    expect_pair(account, LONG_PAIR, !ahead_frees, 1, 0, 0, long_left, {what, ", long pair"});
    expect_pair(account, SHORT_PAIR, !own_frees, -1, 0, 0, -short_left, {what, ", short pair"});
    expect_pair(account, FLAT_PAIR, accepted, 0, 1, 0, 0, {what, ", third pair"});
    expect_account(account, wide_t'(accepted), 0, own_quantity - ahead_quantity, gross_after,
                   {what, ", after the slot"});
  endtask

  task run();
    if (env.num_sessions < 2) begin
      szp_tb_log::error("the two fills need two execution streams, so this test needs the large build");
      env.finish_checks();
      return;
    end
    entry_net = wide_t'(HIGH_FILLS) * extreme_notional() - wide_t'(HIGH_FILLS - 1) * QTY_MAX;
    venue_off();
    env.reset_block();
    env.wait_ready();
    env.audit_sink_ready = 1;

    step("accounts 0 to 3 with a gross limit of 1,000,000, three instruments without a tick");
    for (int account = 0; account < ACCOUNTS; account++) env.stage_account(account, gross_account());
    env.stage_instrument(1, untick_instrument());
    env.stage_instrument(2, untick_instrument());
    env.stage_instrument(3, untick_instrument());
    env.insert_instrument(LONG_PAIR, 1);
    env.insert_instrument(SHORT_PAIR, 2);
    env.insert_instrument(FLAT_PAIR, 3);
    env.commit_and_settle();

    build_up();
    close_case(0, 1, 1, "both pairs freed");
    close_case(1, 1, 0, "pair freed one slot ahead");
    close_case(2, 0, 1, "pair freed in the own slot");
    close_case(3, 0, 0, "neither pair freed");

    if (forwarded != expected_forwarded || gross_rejects != expected_rejects) begin
      szp_tb_log::error($sformatf("%0d orders forwarded and %0d rejected with GROSS_LIMIT, expected %0d and %0d",
                                  forwarded, gross_rejects, expected_forwarded, expected_rejects));
    end
    expect_anomalies(ACCOUNTS * (4 * HIGH_FILLS), "unattributed fills");
    env.finish_checks();
  endtask
endclass
