// Net limits across the range of NET

// Unattributed fills move NET against the orders of one side, buys in net_limit_far_toward and
// sells in net_limit_far_toward_sell, and risk-reducing orders of that side then meet only the
// net limit of their side. R is the largest notional of one record, (2^63-1)(2^32-1), and q is
// 2^32-1.
//
// Account 0 holds NET at 129 R + 131 q against the orders, about 1.008 x 2^102, with a net limit
// of 0. Of 131 orders of R on a pair that is 131 q the other way, the 130th and 131st fail.
// Fills of the order side then carry NET past zero, so that the net compare of one more order
// of 1 at 1 sums to about 2^103 + 2^96, which a signed compare of 104 bits wraps to a negative
// sum.
//
// Account 1 holds NET within 2^72 of its end and has a net limit of 2^96-1, which lets 258
// orders of R raise AB (AS for sells) to about 2^103 + 2^96. NET then swings to within 2^72 of
// its other end. One more order of 1 at 1 makes the compare sum just below 2^104 + 2^96, which a
// signed compare of 104 or 105 bits wraps to a sum within the limit. An order of R follows and
// takes the sum to about 2^104 + 3 x 2^95. AB cannot pass 2^103 + 2^96 while NET stays inside
// its range, so that is close to the largest sum the ports can produce.
class szp_test_net_range extends szp_test_ledger_readback;
  localparam u64_t FIRST = 1007;
  localparam u64_t SECOND = 1014;

  bit sell;
  int order_side;
  int fill_side;
  int net_reason;
  string order_name;

  // Sign of NET that the fills against the orders leave
  wide_t against;
  int flagged;

  function new(szp_tb_env env, bit sell = 0);
    super.new(env);
    this.sell = sell;
    order_side = sell ? 1 : 0;
    fill_side = sell ? 0 : 1;
    net_reason = sell ? REASON_NET_SHORT_LIMIT : REASON_NET_LONG_LIMIT;
    order_name = sell ? "sell" : "buy";
    against = sell ? 1 : -1;
  endfunction

  // Tight limits on the order side except the net limit, wide ones on the other
  function szp_account_entry one_sided(logic [NOTIONAL_W-1:0] net_limit);
    szp_account_entry entry = wide_account();
    entry.gross = 1000;
    if (sell) begin
      entry.open_sell = 1000;
      entry.net_short = net_limit;
    end else begin
      entry.open_buy = 1000;
      entry.net_long = net_limit;
    end
    return entry;
  endfunction

  // No tick, collar or reference, every quantity and notional a record can carry
  function szp_instrument_entry plain_instrument();
    szp_instrument_entry entry = env.open_instrument(0);
    entry.max_quantity = '1;
    entry.max_notional = '1;
    entry.max_long = '1;
    entry.max_short = '1;
    return entry;
  endfunction

  function void queue_fills(int account, u64_t instrument, int side, int count, longint quantity,
                            longint price);
    for (int fill = 0; fill < count; fill++) begin
      queue_unattributed(account, instrument, side, quantity, price);
    end
    flagged += count;
  endfunction

  // Left side of the net compare, NET + AB + N for a buy and AS + N - NET for a sell
  function wide_t net_sum(wide_t open, wide_t net, wide_t notional);
    return open + notional - against * net;
  endfunction

  task expect_ledger(int account, wide_t open, wide_t net, wide_t gross, string what);
    expect_account(account, sell ? 0 : open, sell ? open : 0, net, gross, what);
  endtask

  task expect_entry(int account, u64_t instrument, wide_t position, wide_t open_quantity,
                    wide_t net, string what);
    expect_pair(account, instrument, 1, position, sell ? 0 : open_quantity,
                sell ? open_quantity : 0, net, what);
  endtask

  // Send orders back to back and check each outcome against the net rule worked in turn
  task order_burst(int account, u64_t instrument, int count, longint quantity, longint price,
                   wide_t net, logic [NOTIONAL_W-1:0] limit, output int forwarded);
    wide_t notional = wide_t'(price) * wide_t'(quantity);
    wide_t open = 0;
    u64_t numbers[$];
    bit passes[$];
    u64_t coid;
    int refused = 0;
    forwarded = 0;

    // Work out the outcomes before any order is sent
    for (int number = 0; number < count; number++) begin
      passes.push_back(net_sum(open, net, notional) <= wide_t'(limit));
      if (passes[number]) open += notional;
    end

    for (int number = 0; number < count; number++) begin
      order_rec_t rec = env.clients[0].new_order(account, instrument, order_side, quantity, price,
                                                 coid);
      env.decided[0].delete(rec.seq_num);
      numbers.push_back(u64_t'(rec.seq_num));
      env.send_order(0, rec);
    end
    env.wait_quiet();

    foreach (numbers[number]) begin
      szp_txn txn;
      string what = $sformatf("account %0d %s %0d", account, order_name, number + 1);
      env.wait_decision(0, numbers[number], txn);
      if (txn == null) continue;
      if (txn.on_reject_port) refused++;
      else forwarded++;
      expect_reason(txn, passes[number] ? REASON_NONE : net_reason, what);
    end
    $display("[cycle %0d] account %0d: %0d of %0d %ss forwarded, %0d rejected", env.cycle,
             account, forwarded, count, order_name, refused);
  endtask

  task run();
    szp_txn txn;
    int forwarded;
    wide_t extreme = extreme_notional();
    wide_t quantity = wide_t'(QTY_MAX);
    wide_t net;
    wide_t open;
    wide_t sum;
    logic [NOTIONAL_W-1:0] wide_limit = '1;
    venue_off();
    bring_up(2, 0);
    env.audit_sink_ready = 1;

    step($sformatf("accounts 0 and 1 with %s limits of 1,000, instruments %0d and %0d",
                   order_name, FIRST, SECOND));
    env.stage_account(0, one_sided(0));
    env.stage_account(1, one_sided(wide_limit));
    env.stage_instrument(1, plain_instrument());
    env.stage_instrument(2, plain_instrument());
    env.insert_instrument(FIRST, 1);
    env.insert_instrument(SECOND, 2);
    env.commit_and_settle();

    // Account 0, NET beyond 2^102
    step("account 0: 129 extreme fills and 131 fills at 1 against the orders");
    queue_fills(0, FIRST, fill_side, 129, QTY_MAX, PRICE_MAX);
    queue_fills(0, SECOND, fill_side, 131, QTY_MAX, 1);
    env.wait_quiet();
    net = against * (129 * extreme + 131 * quantity);
    expect_reached(against * net > (wide_t'(1) << 102), "account 0 NET beyond 2^102");
    expect_ledger(0, 0, net, 129 * extreme + 131 * quantity, "account 0 NET far out");
    expect_entry(0, FIRST, against * 129 * quantity, 0, against * 129 * extreme,
                 "account 0 extreme fills");
    expect_entry(0, SECOND, against * 131 * quantity, 0, against * 131 * quantity,
                 "account 0 fills at 1");

    step($sformatf("account 0: 131 risk-reducing %ss of R against a net limit of 0", order_name));
    order_burst(0, SECOND, 131, QTY_MAX, PRICE_MAX, net, 0, forwarded);
    expect_reached(forwarded > 0 && forwarded < 131, "account 0 net limit reached");
    open = forwarded * extreme;
    expect_ledger(0, open, net, 129 * extreme + 131 * quantity, "account 0 after the orders");
    expect_entry(0, SECOND, against * 131 * quantity, forwarded * quantity,
                 against * 131 * quantity, "account 0 after the orders");

    // Account 0, NET + AB + N past 2^103
    step("account 0: 258 extreme fills with the orders swing NET past zero");
    queue_fills(0, FIRST, order_side, 258, QTY_MAX, PRICE_MAX);
    env.wait_quiet();
    net = -against * (129 * extreme - 131 * quantity);
    sum = net_sum(open, net, 1);
    expect_reached(sum > (wide_t'(1) << 103) && sum < (wide_t'(1) << 104),
                   "account 0 net compare between 2^103 and 2^104");
    expect_ledger(0, open, net, 129 * extreme + 131 * quantity, "account 0 NET swung");
    expect_entry(0, FIRST, -against * 129 * quantity, 0, -against * 129 * extreme,
                 "account 0 NET swung");
    $display("[cycle %0d] account 0: net compare of the next order sums to %0d", env.cycle, sum);
    new_order(0, 0, SECOND, order_side, 1, 1, net_reason,
              $sformatf("account 0 risk-reducing %s of 1 at 1", order_name), txn);

    // Account 1, AB beyond 2^103
    step("account 1: 256 extreme fills and 3 fills at 1 against the orders");
    queue_fills(1, FIRST, fill_side, 256, QTY_MAX, PRICE_MAX);
    queue_fills(1, FIRST, fill_side, 2, QTY_MAX, 1);
    queue_fills(1, SECOND, fill_side, 1, QTY_MAX, 1);
    env.wait_quiet();
    net = against * (256 * extreme + 3 * quantity);
    expect_reached(against * net > NET_HIGH - (wide_t'(1) << 72), "account 1 NET near its end");
    expect_ledger(1, 0, net, 256 * extreme + 3 * quantity, "account 1 NET near its end");
    expect_entry(1, FIRST, against * 258 * quantity, 0, against * (256 * extreme + 2 * quantity),
                 "account 1 fills");

    step($sformatf("account 1: 258 risk-reducing %ss of R against a net limit of 2^96-1",
                   order_name));
    order_burst(1, FIRST, 258, QTY_MAX, PRICE_MAX, net, wide_limit, forwarded);
    open = forwarded * extreme;
    expect_reached(open > (wide_t'(1) << 103), "account 1 open notional beyond 2^103");
    expect_ledger(1, open, net, 256 * extreme + 3 * quantity, "account 1 after the orders");

    // Account 1, NET + AB + N past 2^104
    step("account 1: 512 extreme fills with the orders take NET near its other end");
    queue_fills(1, FIRST, order_side, 512, QTY_MAX, PRICE_MAX);
    env.wait_quiet();
    net = -against * (256 * extreme - 3 * quantity);
    sum = net_sum(open, net, 1);
    expect_reached(-against * net > NET_HIGH - (wide_t'(1) << 72),
                   "account 1 NET near its other end");
    expect_reached(sum > (wide_t'(1) << 104) && sum < (wide_t'(1) << 104) + (wide_t'(1) << 96),
                   "account 1 net compare just beyond 2^104");
    expect_ledger(1, open, net, 256 * extreme - quantity, "account 1 NET swung");
    expect_entry(1, FIRST, -against * 254 * quantity, forwarded * quantity,
                 -against * (256 * extreme - 2 * quantity), "account 1 NET swung");
    $display("[cycle %0d] account 1: net compare of the next order sums to %0d", env.cycle, sum);
    new_order(0, 1, SECOND, order_side, 1, 1, net_reason,
              $sformatf("account 1 risk-reducing %s of 1 at 1", order_name), txn);
    sum = net_sum(open, net, extreme);
    $display("[cycle %0d] account 1: net compare of an order of R sums to %0d", env.cycle, sum);
    new_order(0, 1, SECOND, order_side, QTY_MAX, PRICE_MAX, net_reason,
              $sformatf("account 1 risk-reducing %s of R", order_name), txn);

    expect_anomalies(flagged, "unattributed fills");
    env.finish_checks();
  endtask
endclass
