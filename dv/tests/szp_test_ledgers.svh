// Report matching by side and saturating ledger sums

// Readback of ledger rows and order states against the model and a figure worked out by hand
virtual class szp_test_ledger_readback extends szp_test;
  localparam wide_t NET_LOW = -(wide_t'(1) << 103);
  localparam wide_t NET_HIGH = (wide_t'(1) << 103) - 1;
  localparam wide_t GROSS_HIGH = (wide_t'(1) << 104) - 1;
  localparam longint QTY_MAX = 64'hFFFF_FFFF;
  localparam longint PRICE_MAX = 64'h7FFF_FFFF_FFFF_FFFF;

  // Handle that no order of these tests takes
  localparam int NO_HANDLE = 16'hFFFF;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // Largest notional a single fill can carry
  static function wide_t extreme_notional();
    return wide_t'(PRICE_MAX) * wide_t'(QTY_MAX);
  endfunction

  function szp_account_entry wide_account();
    szp_account_entry entry = new();
    entry.open_buy = '1;
    entry.open_sell = '1;
    entry.net_long = '1;
    entry.net_short = '1;
    entry.gross = '1;
    entry.enabled = 1;
    return entry;
  endfunction

  // Any price and quantity passes the static checks
  function szp_instrument_entry wide_instrument();
    szp_instrument_entry entry = env.open_instrument(1);
    entry.max_quantity = '1;
    entry.max_notional = '1;
    entry.max_long = 64'd1 << 62;
    entry.max_short = 64'd1 << 62;
    return entry;
  endfunction

  // Queue an execution report on session 0 without waiting for it
  function void queue_report(logic [7:0] msg_type, int account, u64_t instrument, int side,
                             int handle, int generation, u64_t coid, longint quantity,
                             longint price);
    exec_rec_t rec = szp_tb_records::report(msg_type, 0, env.venues[0].next_seq++, coid, account,
                                            instrument, side, handle, generation, quantity, price);
    env.send_report(0, rec);
  endfunction

  // Queue fills that match no order
  function void queue_unattributed(int account, u64_t instrument, int side, longint quantity,
                                   longint price);
    queue_report(EXEC_PARTIAL_FILL, account, instrument, side, NO_HANDLE, 0, 64'hFFFF_0000,
                 quantity, price);
  endfunction

  task expect_account(int account, wide_t open_buy, wide_t open_sell, wide_t net, wide_t gross,
                      string what);
    bit hit;
    logic [LIMIT_ENTRY_W-1:0] data;
    szp_model_account row = env.model.account_row(account);
    wide_t seen[4];
    wide_t modeled[4];
    wide_t expected[4];
    string names[4] = '{"AB", "AS", "NET", "G"};
    env.read_row(0, account, 0, 16, hit, data);
    foreach (seen[field]) seen[field] = wide_t'(data[128*field+:128]);
    modeled = '{row.open_buy, row.open_sell, row.net, row.gross};
    expected = '{open_buy, open_sell, net, gross};
    if (!hit) szp_tb_log::error($sformatf("%s: account %0d readback missed", what, account));
    foreach (seen[field]) begin
      if (seen[field] != modeled[field] || seen[field] != expected[field]) begin
        szp_tb_log::error($sformatf("%s: account %0d %s reads %0d, the model holds %0d, expected %0d",
                                    what, account, names[field], seen[field], modeled[field],
                                    expected[field]));
      end
    end
    $display("[cycle %0d] %s: account %0d AB %0d AS %0d NET %0d G %0d", env.cycle, what, account,
             seen[0], seen[1], seen[2], seen[3]);
  endtask

  task expect_pair(int account, u64_t instrument, bit present, wide_t position, wide_t open_buy,
                   wide_t open_sell, wide_t net, string what);
    bit hit;
    logic [LIMIT_ENTRY_W-1:0] data;
    u64_t key = szp_gate_model::entry_key(account, instrument);
    szp_model_entry entry = env.model.entries.exists(key) ? env.model.entries[key] : null;
    wide_t seen[4];
    wide_t modeled[4];
    wide_t expected[4];
    string names[4] = '{"P", "OB", "OS", "net"};
    env.read_row(1, account, instrument, 12, hit, data);
    if (hit != present || (entry != null) != present) begin
      szp_tb_log::error($sformatf("%s: pair %0d/%0d hit %0d, the model has %0d entry, expected %0d",
                                  what, account, instrument, hit, entry != null, present));
      return;
    end
    if (!present) return;
    seen = '{wide_t'($signed(data[63:0])), wide_t'(data[127:64]), wide_t'(data[191:128]),
             wide_t'(data[383:256])};
    modeled = '{entry.position, entry.open_buy_qty, entry.open_sell_qty, entry.net};
    expected = '{position, open_buy, open_sell, net};
    foreach (seen[field]) begin
      if (seen[field] != modeled[field] || seen[field] != expected[field]) begin
        szp_tb_log::error($sformatf("%s: pair %0d/%0d %s reads %0d, the model holds %0d, expected %0d",
                                    what, account, instrument, names[field], seen[field],
                                    modeled[field], expected[field]));
      end
    end
    $display("[cycle %0d] %s: pair %0d/%0d P %0d OB %0d OS %0d net %0d", env.cycle, what, account,
             instrument, seen[0], seen[1], seen[2], seen[3]);
  endtask

  // Order state of a forwarded order: live flag, filled quantity, R and Q
  task expect_order_state(szp_txn forwarded, bit live, longint filled, wide_t reserved,
                          wide_t quantity, string what);
    bit hit;
    logic [LIMIT_ENTRY_W-1:0] data;
    order_rec_t out = forwarded.out_image;
    szp_model_order order = env.model.orders[int'(out.handle)];
    wide_t seen[4];
    wide_t modeled[4];
    wide_t expected[4];
    string names[4] = '{"live", "filled", "R", "Q"};
    env.read_row(2, int'(out.handle), 0, 16, hit, data);
    seen = '{wide_t'(data[1]), wide_t'(data[359:328]), wide_t'(data[455:360]),
             wide_t'(data[487:456])};
    modeled = '{wide_t'(order.live), wide_t'(order.filled), szp_gate_model::reserved_notional(order),
                szp_gate_model::reserved_quantity(order)};
    expected = '{wide_t'(live), wide_t'(filled), reserved, quantity};
    if (data[15:8] != out.generation || order.generation != int'(out.generation)) begin
      szp_tb_log::error($sformatf("%s: handle %0d reads generation %0d, expected %0d", what,
                                  out.handle, data[15:8], out.generation));
    end
    // The terms and filled quantity of an order that is no longer live are not specified
    if (!live) begin
      seen[1] = 0;
      modeled[1] = 0;
      expected[1] = 0;
    end
    foreach (seen[field]) begin
      if (seen[field] != modeled[field] || seen[field] != expected[field]) begin
        szp_tb_log::error($sformatf("%s: handle %0d %s reads %0d, the model holds %0d, expected %0d",
                                    what, out.handle, names[field], seen[field], modeled[field],
                                    expected[field]));
      end
    end
    $display("[cycle %0d] %s: handle %0d live %0d filled %0d R %0d Q %0d", env.cycle, what,
             out.handle, seen[0], seen[1], seen[2], seen[3]);
  endtask

  // The count moves at the report's ledger stage, after the model has applied it
  task expect_anomalies(int expected, string what);
    logic [31:0] count;
    env.wait_cycles(int'(LEDGER_STAGE) + 4);
    env.read(REG_ANOMALY_COUNT, count);
    if (int'(count) != expected || env.model.anomaly_count != expected) begin
      szp_tb_log::error($sformatf("%s: %0d flagged reports, the model counts %0d, expected %0d",
                                  what, count, env.model.anomaly_count, expected));
    end
  endtask
endclass

// A fill whose side differs from its order's is unattributed, and a non-fill report with the
// other side matches nothing
class szp_test_fill_other_side extends szp_test_ledger_readback;
  localparam u64_t INSTRUMENT = 1000;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // Report for a forwarded order with its side byte replaced
  task report_side(logic [7:0] msg_type, szp_txn forwarded, int side, longint quantity = 0,
                   longint price = 0);
    exec_rec_t rec = env.report_for(0, msg_type, forwarded, quantity, price);
    rec.side = 8'(side);
    send_exec(0, rec);
  endtask

  task run();
    szp_txn buy;
    szp_txn sell;
    szp_txn txn;
    order_rec_t out;
    int flagged = 0;
    venue_off();
    bring_up(4, 1);
    env.audit_sink_ready = 1;
    env.stage_instrument(1, env.open_instrument());
    env.insert_instrument(INSTRUMENT, 1);
    env.commit_and_settle();

    step("buy of 10 at 1,000 takes handle 0");
    new_order(0, 0, INSTRUMENT, 0, 10, 1000, REASON_NONE, "buy", buy);
    out = buy.out_image;
    if (out.handle != 0 || out.generation != 0) begin
      szp_tb_log::error($sformatf("buy took handle %0d generation %0d, expected 0 and 0",
                                  out.handle, out.generation));
    end

    step("partial fill of 2 with side 1 is unattributed");
    report_side(EXEC_PARTIAL_FILL, buy, 1, 2, 1000);
    expect_anomalies(++flagged, "sell fill of a buy");
    expect_order_state(buy, 1, 0, 10_000, 10, "buy after a sell fill");
    expect_pair(0, INSTRUMENT, 1, -2, 10, 0, -2000, "sell fill of a buy");
    expect_account(0, 10_000, 0, -2000, 2000, "sell fill of a buy");

    step("fill of the whole quantity with side 1 is unattributed");
    report_side(EXEC_FILL, buy, 1, 10, 1000);
    expect_anomalies(++flagged, "full sell fill of a buy");
    expect_order_state(buy, 1, 0, 10_000, 10, "buy after a full sell fill");
    expect_pair(0, INSTRUMENT, 1, -12, 10, 0, -12_000, "full sell fill of a buy");
    expect_account(0, 10_000, 0, -12_000, 12_000, "full sell fill of a buy");

    step("side byte 7 reads as a buy and matches");
    report_side(EXEC_PARTIAL_FILL, buy, 7, 3, 1000);
    expect_anomalies(flagged, "fill with side byte 7");
    expect_order_state(buy, 1, 3, 7000, 7, "buy after a fill with side byte 7");
    expect_pair(0, INSTRUMENT, 1, -9, 7, 0, -9000, "fill with side byte 7");
    expect_account(0, 7000, 0, -9000, 9000, "fill with side byte 7");

    step("acknowledgement and cancel with side 1 match nothing");
    report_side(EXEC_ACK, buy, 1);
    report_side(EXEC_CANCELLED, buy, 1);
    flagged += 2;
    expect_anomalies(flagged, "non-fill reports with the other side");
    expect_order_state(buy, 1, 3, 7000, 7, "buy after an unknown cancel");

    step("sell of 20 at 500 on account 1");
    new_order(0, 1, INSTRUMENT, 1, 20, 500, REASON_NONE, "sell", sell);

    step("partial fill of 4 with side 0 and a full fill with side byte 2 are unattributed");
    report_side(EXEC_PARTIAL_FILL, sell, 0, 4, 500);
    report_side(EXEC_FILL, sell, 2, 20, 500);
    flagged += 2;
    expect_anomalies(flagged, "buy fills of a sell");
    expect_order_state(sell, 1, 0, 10_000, 20, "sell after buy fills");
    expect_pair(1, INSTRUMENT, 1, 24, 0, 20, 12_000, "buy fills of a sell");
    expect_account(1, 0, 10_000, 12_000, 12_000, "buy fills of a sell");

    step("cancel with side 0 matches nothing, the sell's own fill ends it");
    report_side(EXEC_CANCELLED, sell, 0);
    report_side(EXEC_FILL, sell, 1, 20, 500);
    expect_anomalies(++flagged, "sell's own fill");
    expect_order_state(sell, 0, 20, 0, 0, "sell after its own fill");
    expect_pair(1, INSTRUMENT, 1, 4, 0, 0, 2000, "sell's own fill");
    expect_account(1, 0, 0, 2000, 2000, "sell's own fill");

    step("the buy is cancelled with its own side");
    expect_order(0, cancel_of(0, buy), REASON_NONE, "cancel of the buy", txn);
    report_side(EXEC_CANCELLED, buy, 0);
    expect_anomalies(flagged, "buy cancelled");
    expect_order_state(buy, 0, 3, 0, 0, "buy after its cancel");
    expect_pair(0, INSTRUMENT, 1, -9, 0, 0, -9000, "buy cancelled");
    expect_account(0, 0, 0, -9000, 9000, "buy cancelled");
    env.finish_checks();
  endtask
endclass

// NET pinned at either end by extreme unattributed fills, and the net limits against it
class szp_test_net_notional_ends extends szp_test_ledger_readback;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // Fills spread over the instruments of indexes 0 to 3, a quarter of them on each
  task extreme_fills(int account, int side, int count);
    for (int fill = 0; fill < count; fill++) begin
      queue_unattributed(account, env.instrument_id(fill % 4), side, QTY_MAX, PRICE_MAX);
    end
    env.wait_quiet();
  endtask

  task expect_quarters(int account, int side, int count, string what);
    wide_t quarter = wide_t'(count / 4);
    wide_t sign = side == 1 ? -1 : 1;
    for (int index = 0; index < 4; index++) begin
      expect_pair(account, env.instrument_id(index), 1, sign * quarter * QTY_MAX, 0, 0,
                  sign * quarter * extreme_notional(), what);
    end
  endtask

  task run();
    szp_account_entry limits;
    szp_txn resting_sell;
    szp_txn resting_buy;
    szp_txn txn;
    wide_t extreme = extreme_notional();
    u64_t spare = env.instrument_id(4);
    u64_t resting = env.instrument_id(5);
    venue_off();
    bring_up(4, 6);
    env.audit_sink_ready = 1;

    step("account 0 with net_short 2^95-1, account 1 wide, instruments with a tick of 1");
    limits = wide_account();
    limits.net_short = (96'd1 << 95) - 1;
    env.stage_account(0, limits);
    env.stage_account(1, wide_account());
    for (int index = 0; index < 6; index++) env.stage_instrument(index, wide_instrument());
    env.commit_and_settle();

    step("resting orders before the fills");
    new_order(0, 0, resting, 1, 10, 100, REASON_NONE, "resting sell", resting_sell);
    new_order(0, 1, resting, 0, 10, 100, REASON_NONE, "resting buy", resting_buy);

    step("300 extreme sell fills on account 0 pin NET at -2^103");
    extreme_fills(0, 1, 300);
    expect_anomalies(300, "extreme sell fills");
    expect_account(0, 0, 1000, NET_LOW, 300 * extreme, "NET at its low end");
    expect_quarters(0, 1, 300, "extreme sell fills");

    step("orders against NET at -2^103");
    new_order(0, 0, spare, 1, 1, 1, REASON_NET_SHORT_LIMIT, "sell of 1 at 1", txn);
    new_order(0, 0, spare, 0, 1, 1, REASON_NET_LONG_LIMIT, "buy of 1 at 1", txn);
    new_order(0, 0, env.instrument_id(0), 0, 1, 1, REASON_NET_LONG_LIMIT, "reducing buy", txn);
    expect_order(0, replace_of(0, resting_sell, 12, 100), REASON_NET_SHORT_LIMIT,
                 "sell raised", txn);
    expect_order(0, replace_of(0, resting_sell, 8, 100), REASON_NONE, "sell lowered", txn);
    expect_order(0, cancel_of(0, resting_sell), REASON_NONE, "sell cancelled", txn);

    step("50 extreme buy fills leave NET at -2^103");
    for (int fill = 0; fill < 50; fill++) queue_unattributed(0, spare, 0, QTY_MAX, PRICE_MAX);
    env.wait_quiet();
    expect_account(0, 0, 1000, NET_LOW, 350 * extreme, "NET stays at its low end");
    expect_pair(0, spare, 1, 50 * wide_t'(QTY_MAX), 0, 0, 50 * extreme, "extreme buy fills");
    new_order(0, 0, spare, 1, 1, 1, REASON_NET_SHORT_LIMIT, "sell after the buy fills", txn);
    new_order(0, 0, resting, 0, 1, 1, REASON_NET_LONG_LIMIT, "buy after the buy fills", txn);

    step("300 extreme buy fills on account 1 pin NET at 2^103-1");
    extreme_fills(1, 0, 300);
    expect_account(1, 1000, 0, NET_HIGH, 300 * extreme, "NET at its high end");
    expect_quarters(1, 0, 300, "extreme buy fills");

    step("orders against NET at 2^103-1");
    new_order(0, 1, spare, 1, 1, 1, REASON_NET_SHORT_LIMIT, "sell of 1 at 1", txn);
    new_order(0, 1, spare, 0, 1, 1, REASON_NET_LONG_LIMIT, "buy of 1 at 1", txn);
    new_order(0, 1, env.instrument_id(0), 1, 1, 1, REASON_NET_SHORT_LIMIT, "reducing sell", txn);
    expect_order(0, replace_of(0, resting_buy, 12, 100), REASON_NET_LONG_LIMIT, "buy raised", txn);
    expect_order(0, replace_of(0, resting_buy, 8, 100), REASON_NONE, "buy lowered", txn);

    step("50 extreme sell fills leave NET at 2^103-1");
    for (int fill = 0; fill < 50; fill++) queue_unattributed(1, spare, 1, QTY_MAX, PRICE_MAX);
    env.wait_quiet();
    expect_account(1, 1000, 0, NET_HIGH, 350 * extreme, "NET stays at its high end");
    new_order(0, 1, spare, 1, 1, 1, REASON_NET_SHORT_LIMIT, "sell after the sell fills", txn);
    expect_order(0, cancel_of(0, resting_buy), REASON_NONE, "buy cancelled", txn);
    env.finish_checks();
  endtask
endclass

// An entry's net notional and G pinned at their ends, the gross limit against G at its end, and
// an entry freed with its net notional at an end
class szp_test_entry_gross_ends extends szp_test_ledger_readback;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    szp_txn txn;
    szp_txn reducing_sell;
    szp_txn reducing_buy;
    wide_t extreme = extreme_notional();
    wide_t rounds = 260;
    wide_t long_position = rounds * QTY_MAX;
    u64_t long_pair = env.instrument_id(0);
    u64_t short_pair = env.instrument_id(1);
    u64_t spare = env.instrument_id(2);
    venue_off();
    bring_up(4, 3);
    env.audit_sink_ready = 1;

    step("account 0 wide, instruments with a tick of 1");
    env.stage_account(0, wide_account());
    for (int index = 0; index < 3; index++) env.stage_instrument(index, wide_instrument());
    env.commit_and_settle();

    // Alternate the sides so that NET stays near zero while both entries climb to their ends
    step("260 rounds of an extreme buy on one pair and an extreme sell on another");
    for (int round = 0; round < rounds; round++) begin
      queue_unattributed(0, long_pair, 0, QTY_MAX, PRICE_MAX);
      queue_unattributed(0, short_pair, 1, QTY_MAX, PRICE_MAX);
    end
    env.wait_quiet();
    expect_pair(0, long_pair, 1, long_position, 0, 0, NET_HIGH, "entry net at its high end");
    expect_pair(0, short_pair, 1, -long_position, 0, 0, NET_LOW, "entry net at its low end");
    expect_account(0, 0, 0, 0, GROSS_HIGH, "G at its end");

    step("orders against G at its end");
    new_order(0, 0, spare, 0, 1, 1, REASON_GROSS_LIMIT, "buy on a flat pair", txn);
    new_order(0, 0, spare, 1, 1, 1, REASON_GROSS_LIMIT, "sell on a flat pair", txn);
    new_order(0, 0, long_pair, 1, 1, 1, REASON_NONE, "reducing sell", reducing_sell);
    new_order(0, 0, short_pair, 0, 1, 1, REASON_NONE, "reducing buy", reducing_buy);
    new_order(0, 0, long_pair, 0, 1, 1, REASON_GROSS_LIMIT, "buy adding to the long", txn);
    expect_order(0, cancel_of(0, reducing_sell), REASON_NONE, "cancel of the reducing sell", txn);
    report(0, EXEC_CANCELLED, reducing_sell);
    expect_order(0, cancel_of(0, reducing_buy), REASON_NONE, "cancel of the reducing buy", txn);
    report(0, EXEC_CANCELLED, reducing_buy);

    step("a small opposite fill leaves the entry net at its end");
    queue_unattributed(0, long_pair, 1, 1, 1);
    env.wait_quiet();
    expect_pair(0, long_pair, 1, long_position - 1, 0, 0, NET_HIGH, "small sell on the long pair");
    expect_account(0, 0, 0, -1, GROSS_HIGH, "small sell on the long pair");

    step("a pair opened and closed leaves G at its end");
    queue_unattributed(0, spare, 0, 1, 1000);
    queue_unattributed(0, spare, 1, 1, 1000);
    env.wait_quiet();
    expect_pair(0, spare, 0, 0, 0, 0, 0, "pair opened and closed");
    expect_account(0, 0, 0, -1, GROSS_HIGH, "pair opened and closed");

    step("sells at a price of 1 bring the long pair flat, which frees it");
    for (int fill = 1; fill < rounds; fill++) queue_unattributed(0, long_pair, 1, QTY_MAX, 1);
    queue_unattributed(0, long_pair, 1, QTY_MAX - 1, 1);
    env.wait_quiet();
    expect_pair(0, long_pair, 0, 0, 0, 0, 0, "long pair flat");
    expect_account(0, 0, 0, -long_position, GROSS_HIGH, "long pair flat");

    step("the freed pair restarts from zero");
    queue_unattributed(0, long_pair, 0, 5, 1000);
    env.wait_quiet();
    expect_pair(0, long_pair, 1, 5, 0, 0, 5000, "long pair allocated again");
    expect_account(0, 0, 0, 5000 - long_position, GROSS_HIGH, "long pair allocated again");
    expect_anomalies(int'(3 * rounds) + 4, "unattributed fills");
    env.finish_checks();
  endtask
endclass
