// Open notional across the wrap of its running sums

// An order the test has sent, with the decision it predicts
class szp_open_totals_order;
  order_rec_t rec;
  int side;
  wide_t notional;
  int reason;
  string what;
  szp_txn txn;
endclass

// One account takes and releases extreme orders on both sides until the reserved notional of each
// side has passed 2^104 twice. Every round places orders exactly at and one past the limit that
// binds at that moment (open, net or gross), and the test predicts each decision from its own
// sums of AB, AS and NET.
class szp_test_open_totals_wrap extends szp_test_ledger_readback;
  localparam int ACCOUNT = 1;
  localparam wide_t TOTAL_WRAP = wide_t'(1) << 104;
  localparam wide_t NET_LIMIT = (wide_t'(1) << 96) - 1;
  localparam wide_t OPEN_LIMIT = NET_LIMIT - (wide_t'(1) << 88);
  localparam wide_t GROSS_LIMIT = NET_LIMIT - (wide_t'(1) << 63);

  // NET moves between plus and minus this many times QTY_MAX
  localparam wide_t NET_UNITS = wide_t'(1) << 58;

  u64_t instrument;
  int rounds;

  // Own figures of the account
  wide_t open_sum[2];
  wide_t net;
  wide_t reserved[2];
  int placed[2];
  int extremes[2];

  // Orders sent and not yet decided, and accepted orders not yet released
  szp_open_totals_order sent[$];
  szp_open_totals_order live[$];

  // Probes at each limit by reason code and side, before and after their side's sum wraps
  int before_wrap[int];
  int after_wrap[int];

  function new(szp_tb_env env);
    super.new(env);
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 640;

    // Clear the sums, which are 4-state and start random under +verilator+rand+reset+2
    open_sum = '{0, 0};
    reserved = '{0, 0};
    net = 0;
  endfunction

  function string side_name(int side);
    return side == 0 ? "buy" : "sell";
  endfunction

  static function int probe_key(int code, int side);
    return 2 * code + side;
  endfunction

  // Room left under each limit for one more order of a side, in reason code order
  function void rooms(int side, output wide_t room[3], output int codes[3]);
    if (side == 0) begin
      room[0] = OPEN_LIMIT - open_sum[0];
      room[1] = NET_LIMIT - net - open_sum[0];
      codes = '{REASON_OPEN_BUY_LIMIT, REASON_NET_LONG_LIMIT, REASON_GROSS_LIMIT};
    end else begin
      room[0] = OPEN_LIMIT - open_sum[1];
      room[1] = NET_LIMIT + net - open_sum[1];
      codes = '{REASON_OPEN_SELL_LIMIT, REASON_NET_SHORT_LIMIT, REASON_GROSS_LIMIT};
    end
    room[2] = GROSS_LIMIT - open_sum[0] - open_sum[1];
  endfunction

  // Lowest code among the limits that the notional exceeds
  function int predict(int side, wide_t notional);
    wide_t room[3];
    int codes[3];
    rooms(side, room, codes);
    for (int check = 0; check < 3; check++) if (notional > room[check]) return codes[check];
    return REASON_NONE;
  endfunction

  // Limit with the least room, the lowest code on a tie
  function int binding(int side, output wide_t least);
    wide_t room[3];
    int codes[3];
    int choice = 0;
    rooms(side, room, codes);
    for (int check = 1; check < 3; check++) if (room[check] < room[choice]) choice = check;
    least = room[choice];
    return codes[choice];
  endfunction

  // Queue a new order and book it at once when the test expects it to pass
  function void send_new(int side, longint quantity, longint price, string what);
    szp_open_totals_order item = new();
    u64_t coid;
    item.side = side;
    item.notional = wide_t'(quantity) * wide_t'(price);
    item.reason = predict(side, item.notional);
    item.what = $sformatf("%s %s of %0d at %0d", side_name(side), what, quantity, price);
    item.rec = env.clients[0].new_order(ACCOUNT, instrument, side, quantity, price, coid);
    if (item.reason == REASON_NONE) begin
      open_sum[side] += item.notional;
      reserved[side] += item.notional;
      placed[side]++;
    end
    env.decided[0].delete(item.rec.seq_num);
    env.clients[0].send(item.rec);
    sent.push_back(item);
  endfunction

  // Check every queued decision and keep the accepted orders
  task collect();
    while (sent.size() > 0) begin
      szp_open_totals_order item = sent.pop_front();
      env.wait_decision(0, item.rec.seq_num, item.txn);
      expect_reason(item.txn, item.reason, item.what);
      if (item.txn != null && !item.txn.on_reject_port && item.reason == REASON_NONE)
        live.push_back(item);
    end
  endtask

  // Place one extreme order near 2^95 and return it
  task place_extreme(int side, output szp_open_totals_order item);
    longint price = PRICE_MAX - longint'($urandom_range(65535));
    send_new(side, QTY_MAX, price, "extreme");
    item = sent[$];
    extremes[side]++;
    collect();
    if (item.reason != REASON_NONE) begin
      szp_tb_log::error($sformatf("%s: the test expects reason %0d", item.what, item.reason));
    end
    if (live.size() > 0 && live[$] == item) void'(live.pop_back());
  endtask

  // Fill the room down to less than 2^33, then probe one over, one under and at the limit
  task probe(int side);
    wide_t least;
    int code = binding(side, least);
    if (least < 1 || least > 4 * extreme_notional()) begin
      szp_tb_log::error($sformatf("%s probe: room %0d under limit %0d", side_name(side), least,
                                  code));
      return;
    end
    while (least > wide_t'(PRICE_MAX) - 1) begin
      wide_t price = least / wide_t'(QTY_MAX) - 1;
      if (price > wide_t'(PRICE_MAX)) price = wide_t'(PRICE_MAX);
      send_new(side, QTY_MAX, longint'(price), "filler");
      least -= price * wide_t'(QTY_MAX);
    end
    send_new(side, 1, longint'(least + 1), $sformatf("one over limit %0d", code));
    if (least > 1) begin
      send_new(side, 1, longint'(least - 1), $sformatf("one under limit %0d", code));
      send_new(side, 1, 1, $sformatf("last unit of limit %0d", code));
    end else begin
      send_new(side, 1, 1, $sformatf("exactly at limit %0d", code));
    end
    send_new(side, 1, 1, $sformatf("one over the full limit %0d", code));
    if (reserved[side] >= TOTAL_WRAP) after_wrap[probe_key(code, side)]++;
    else before_wrap[probe_key(code, side)]++;
    collect();
  endtask

  // Cancel orders and answer each cancel with EXEC_CANCELLED
  task cancel_all(szp_open_totals_order items[$]);
    szp_open_totals_order cancels[$];
    foreach (items[k]) begin
      szp_open_totals_order item = new();
      item.rec = cancel_of(0, items[k].txn);
      item.reason = REASON_NONE;
      item.what = $sformatf("cancel of %s", items[k].what);
      env.decided[0].delete(item.rec.seq_num);
      env.clients[0].send(item.rec);
      cancels.push_back(item);
    end
    foreach (cancels[k]) begin
      env.wait_decision(0, cancels[k].rec.seq_num, cancels[k].txn);
      expect_reason(cancels[k].txn, REASON_NONE, cancels[k].what);
    end
    foreach (items[k]) begin
      env.send_report(0, env.report_for(0, EXEC_CANCELLED, items[k].txn));
      open_sum[items[k].side] -= items[k].notional;
    end
    env.wait_quiet(4);
  endtask

  // Release the probes and fillers that passed
  task release_probes();
    szp_open_totals_order items[$] = live;
    live.delete();
    cancel_all(items);
  endtask

  // Fill both extremes at prices that move NET to the target
  task fill_pair(szp_open_totals_order buy, szp_open_totals_order sell, wide_t target);
    wide_t step_units = (target - net) / wide_t'(QTY_MAX);
    longint buy_price = longint'(buy.notional / wide_t'(QTY_MAX));
    longint sell_price = longint'(sell.notional / wide_t'(QTY_MAX));
    if (step_units >= 0) sell_price = buy_price - longint'(step_units);
    else buy_price = sell_price + longint'(step_units);
    env.send_report(0, env.report_for(0, EXEC_FILL, buy.txn, QTY_MAX, buy_price));
    env.send_report(0, env.report_for(0, EXEC_FILL, sell.txn, QTY_MAX, sell_price));
    open_sum[0] -= buy.notional;
    open_sum[1] -= sell.notional;
    net += wide_t'(QTY_MAX) * (wide_t'(buy_price) - wide_t'(sell_price));
    env.wait_quiet(4);
  endtask

  // One extreme per side, with probes before, beside and after them
  task run_round(int round, bit read_back);
    bit fill = round % 2;
    int first = (round / 2) % 2;
    int other = 1 - first;
    szp_open_totals_order extreme[2];
    szp_open_totals_order items[$];

    place_extreme(first, extreme[first]);
    probe(first);
    release_probes();

    place_extreme(other, extreme[other]);
    if (read_back) begin
      expect_account(ACCOUNT, open_sum[0], open_sum[1], net, 0,
                     $sformatf("round %0d with both extremes", round));
    end
    probe(first);
    release_probes();
    probe(other);
    release_probes();

    // Fill both, or cancel the first and probe the other side alone
    if (fill) begin
      fill_pair(extreme[0], extreme[1], net == 0 ? NET_UNITS * wide_t'(QTY_MAX) : -net);
    end else begin
      items = {extreme[first]};
      cancel_all(items);
      probe(other);
      release_probes();
      items = {extreme[other]};
      cancel_all(items);
    end
  endtask

  task run();
    szp_account_entry limits;
    int keys[$] = '{probe_key(REASON_OPEN_BUY_LIMIT, 0), probe_key(REASON_NET_LONG_LIMIT, 0),
                    probe_key(REASON_GROSS_LIMIT, 0), probe_key(REASON_OPEN_SELL_LIMIT, 1),
                    probe_key(REASON_NET_SHORT_LIMIT, 1), probe_key(REASON_GROSS_LIMIT, 1)};
    venue_off();
    bring_up(4, 1);
    env.audit_sink_ready = 1;
    instrument = env.instrument_id(0);

    step("account 1 with open and gross limits near 2^96-1, net limits at 2^96-1");
    limits = wide_account();
    limits.open_buy = 96'(OPEN_LIMIT);
    limits.open_sell = 96'(OPEN_LIMIT);
    limits.net_long = 96'(NET_LIMIT);
    limits.net_short = 96'(NET_LIMIT);
    limits.gross = 96'(GROSS_LIMIT);
    env.stage_account(ACCOUNT, limits);
    env.stage_instrument(0, wide_instrument());
    env.commit_and_settle();

    for (int round = 0; round < rounds; round++) begin
      bit unwrapped[2] = '{reserved[0] < TOTAL_WRAP, reserved[1] < TOTAL_WRAP};
      run_round(round, round % 64 == 63);
      for (int side = 0; side < 2; side++) begin
        if (unwrapped[side] && reserved[side] >= TOTAL_WRAP) begin
          step($sformatf("round %0d: %s reserved notional passes 2^104 after %0d extremes and %0d accepted orders in all",
                         round, side_name(side), extremes[side], placed[side]));
        end
      end
      if (round % 64 == 63) begin
        step($sformatf("round %0d: %0d buys and %0d sells accepted, NET %0d", round, placed[0],
                       placed[1], net));
      end
    end

    step("every order released");
    expect_account(ACCOUNT, 0, 0, net, 0, "end of the rounds");
    expect_anomalies(0, "end of the rounds");
    foreach (keys[k]) begin
      int code = keys[k] / 2;
      string name = $sformatf("%s at limit %0d", side_name(keys[k] % 2), code);
      int early = before_wrap.exists(keys[k]) ? before_wrap[keys[k]] : 0;
      int late = after_wrap.exists(keys[k]) ? after_wrap[keys[k]] : 0;
      $display("%s: %0d probes before the wrap of its side, %0d after", name, early, late);
      expect_reached(early > 0 && late > 0, {name, " before and after the wrap"});
    end
    for (int side = 0; side < 2; side++) begin
      $display("%s side: %0d extreme orders, %0d accepted in all, %0d reserved", side_name(side),
               extremes[side], placed[side], reserved[side]);
      expect_reached(extremes[side] >= 600 && reserved[side] >= 2 * TOTAL_WRAP,
                     $sformatf("%s side with 600 extremes and 2 x 2^104 reserved", side_name(side)));
    end
    env.finish_checks();
  endtask
endclass
