// Price collar with and without NEEDS_REFERENCE

class szp_test_collar_reference_present extends szp_test;
  localparam longint REFERENCE = 1_000_000;

  // Instrument IDs by index
  localparam u64_t NARROW = 1007;
  localparam u64_t NARROW_FLAGGED = 1008;
  localparam u64_t WIDE = 1009;
  localparam u64_t WIDE_FLAGGED = 1010;
  localparam u64_t NO_REFERENCE = 1011;
  localparam u64_t NO_REFERENCE_FLAGGED = 1012;

  int side;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task add_instrument(int index, u64_t id, int collar_bps, bit needs_reference);
    szp_instrument_entry entry = env.open_instrument(1);
    entry.max_quantity = '1;
    entry.max_notional = '1;
    entry.collar_bps = 16'(collar_bps);
    entry.needs_reference = needs_reference;
    env.stage_instrument(index, entry);
    env.insert_instrument(id, index);
  endtask

  // Orders of 1 on alternating sides
  task try_price(u64_t id, longint price, int reason, string what);
    szp_txn txn;
    side = 1 - side;
    new_order(0, 0, id, side, 1, price, reason, $sformatf("%0d at %0d: %s", id, price, what), txn);
  endtask

  // Both bounds, one past each, and prices far outside around a positive reference
  task sweep(u64_t id, int collar_bps);
    longint span = REFERENCE * collar_bps / 10_000;
    try_price(id, REFERENCE, REASON_NONE, "reference price");
    try_price(id, REFERENCE + span, REASON_NONE, "upper bound");
    try_price(id, REFERENCE + span + 1, REASON_PRICE_COLLAR, "one above");
    try_price(id, REFERENCE - span, REASON_NONE, "lower bound");
    try_price(id, REFERENCE - span - 1, REASON_PRICE_COLLAR, "one below");
    try_price(id, 2 * REFERENCE, REASON_PRICE_COLLAR, "twice the reference");
    try_price(id, 10 * REFERENCE, REASON_PRICE_COLLAR, "ten times the reference");
    try_price(id, 1, REASON_PRICE_COLLAR, "price of 1");
    try_price(id, 0, REASON_PRICE_COLLAR, "zero");
    try_price(id, -REFERENCE, REASON_PRICE_COLLAR, "negated reference");
  endtask

  task run();
    szp_txn first;
    szp_txn second;
    szp_txn resting;
    szp_txn txn;
    order_rec_t rec;
    u64_t coid;
    venue_off();
    bring_up(4, 1);

    step("instruments with collars of 100 and 5,000 bps, with and without NEEDS_REFERENCE");
    add_instrument(1, NARROW, 100, 0);
    add_instrument(2, NARROW_FLAGGED, 100, 1);
    add_instrument(3, WIDE, 5000, 0);
    add_instrument(4, WIDE_FLAGGED, 5000, 1);
    add_instrument(5, NO_REFERENCE, 100, 0);
    add_instrument(6, NO_REFERENCE_FLAGGED, 100, 1);
    env.commit_and_settle();
    for (int index = 1; index <= 4; index++) env.send_reference(index, REFERENCE);
    env.wait_cycles(60);

    step("an order inside and one outside the collar back to back, without the flag");
    rec = env.clients[0].new_order(0, NARROW, 0, 1, REFERENCE, coid);
    env.decided[0].delete(rec.seq_num);
    env.send_order(0, rec);
    rec = env.clients[0].new_order(0, NARROW, 0, 1, 2 * REFERENCE, coid);
    env.decided[0].delete(rec.seq_num);
    env.send_order(0, rec);
    env.wait_decision(0, rec.seq_num - 1, first);
    env.wait_decision(0, rec.seq_num, second);
    expect_reason(first, REASON_NONE, "buy at the reference");
    expect_reason(second, REASON_PRICE_COLLAR, "buy at twice the reference");

    step("100 bps without and with the flag");
    sweep(NARROW, 100);
    sweep(NARROW_FLAGGED, 100);

    step("5,000 bps without and with the flag");
    sweep(WIDE, 5000);
    sweep(WIDE_FLAGGED, 5000);

    step("no reference price present");
    try_price(NO_REFERENCE, 1, REASON_NONE, "collar skipped");
    try_price(NO_REFERENCE, 5 * REFERENCE, REASON_NONE, "collar skipped");
    try_price(NO_REFERENCE, -3, REASON_NONE, "collar skipped");
    try_price(NO_REFERENCE_FLAGGED, REFERENCE, REASON_NO_REFERENCE, "flagged");

    step("reference prices cleared");
    env.send_reference(1, 0, 1);
    env.send_reference(2, 0, 1);
    env.wait_cycles(60);
    try_price(NARROW, 2 * REFERENCE, REASON_NONE, "collar skipped after a clear");
    try_price(NARROW_FLAGGED, REFERENCE, REASON_NO_REFERENCE, "flagged after a clear");

    step("replaces without the flag");
    new_order(0, 0, WIDE, 0, 5, REFERENCE, REASON_NONE, "resting buy", resting);
    expect_order(0, replace_of(0, resting, 5, REFERENCE * 16 / 10), REASON_PRICE_COLLAR,
                 "replace above the collar", txn);
    expect_order(0, replace_of(0, resting, 5, REFERENCE * 14 / 10), REASON_NONE,
                 "replace inside the collar", txn);

    step("negative and zero reference prices without the flag");
    env.send_reference(3, -REFERENCE);
    env.send_reference(5, 0);
    env.wait_cycles(60);
    try_price(WIDE, -REFERENCE * 3 / 2, REASON_NONE, "lower bound");
    try_price(WIDE, -REFERENCE * 3 / 2 - 1, REASON_PRICE_COLLAR, "one below");
    try_price(WIDE, -REFERENCE / 2, REASON_NONE, "upper bound");
    try_price(WIDE, -REFERENCE / 2 + 1, REASON_PRICE_COLLAR, "one above");
    try_price(WIDE, REFERENCE, REASON_PRICE_COLLAR, "opposite sign");
    try_price(NO_REFERENCE, 0, REASON_NONE, "zero at a zero reference");
    try_price(NO_REFERENCE, 1, REASON_PRICE_COLLAR, "nonzero at a zero reference");
    try_price(NO_REFERENCE, -1, REASON_PRICE_COLLAR, "nonzero at a zero reference");

    // The age limit of 5,000 ns is about 1,950 cycles, so 2,400 cycles make every price stale
    step("stale reference prices");
    env.stage_global(32'd5000);
    env.commit_and_settle();
    env.wait_cycles(2400);
    try_price(WIDE, -REFERENCE * 16 / 10, REASON_PRICE_COLLAR, "stale without the flag");
    try_price(WIDE, -REFERENCE * 14 / 10, REASON_NONE, "stale without the flag");
    try_price(WIDE_FLAGGED, REFERENCE, REASON_STALE_REFERENCE, "stale with the flag");
    env.finish_checks();
  endtask
endclass
