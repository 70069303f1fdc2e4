// Reject reasons, one check at a time

// Static checks and the tick constants refused at staging
class szp_test_static_rejects extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task add_instrument(int index, szp_instrument_entry entry);
    env.stage_instrument(index, entry);
    env.insert_instrument(env.instrument_id(index), index);
  endtask

  task run();
    szp_instrument_entry entry;
    szp_txn txn;
    szp_txn resting;
    longint age_cycles;
    venue_off();
    bring_up(8, 8);

    step("instruments with one limit each");
    env.stage_global(32'd5000);
    entry = env.open_instrument();
    entry.restricted = 1;
    add_instrument(10, entry);
    entry = env.open_instrument();
    entry.halted = 1;
    add_instrument(11, entry);
    entry = env.open_instrument();
    entry.max_quantity = 500;
    add_instrument(12, entry);
    add_instrument(13, env.open_instrument(25));
    add_instrument(14, env.open_instrument(96));
    entry = env.open_instrument();
    entry.needs_reference = 1;
    add_instrument(15, entry);
    entry = env.open_instrument();
    entry.needs_reference = 1;
    entry.collar_bps = 100;
    add_instrument(16, entry);
    entry = env.open_instrument(1);
    entry.max_notional = 96'd1_000_000;
    entry.max_quantity = 32'hFFFF_FFFF;
    add_instrument(17, entry);
    entry = env.open_instrument();
    entry.restricted = 1;
    entry.max_quantity = 5;
    add_instrument(18, entry);
    entry = env.open_instrument(1);
    add_instrument(19, entry);

    step("tick constants that staging must refuse");
    entry = env.open_instrument(100);
    entry.tick_odd = 64'd4;
    env.stage_instrument(20, entry, 2);
    entry = env.open_instrument(25);
    entry.tick_inverse = entry.tick_inverse + 2;
    env.stage_instrument(20, entry, 2);
    entry = env.open_instrument(25);
    entry.tick_bound = entry.tick_bound + 1;
    env.stage_instrument(20, entry, 2);
    entry = env.open_instrument(25);
    entry.tick_bound = entry.tick_bound - 1;
    env.stage_instrument(20, entry, 2);
    env.commit_and_settle();

    step("flags, quantity and notional");
    new_order(0, 0, env.instrument_id(10), 0, 10, 1000, REASON_RESTRICTED, "restricted", txn);
    new_order(0, 0, env.instrument_id(11), 1, 10, 1000, REASON_HALTED, "halted", txn);
    new_order(0, 0, env.instrument_id(12), 0, 500, 1000, REASON_NONE, "quantity at the maximum",
              txn);
    new_order(0, 0, env.instrument_id(12), 0, 501, 1000, REASON_MAX_QUANTITY, "quantity above",
              txn);
    new_order(0, 0, env.instrument_id(18), 0, 50, 1000, REASON_RESTRICTED,
              "restricted before quantity", txn);
    new_order(0, 0, env.instrument_id(17), 0, 10, 100000, REASON_NONE, "notional at the maximum",
              txn);
    new_order(0, 0, env.instrument_id(17), 1, 10, -100000, REASON_NONE, "negative price notional",
              txn);
    new_order(0, 0, env.instrument_id(17), 0, 11, 100000, REASON_MAX_NOTIONAL, "notional above",
              txn);
    new_order(0, 0, env.instrument_id(17), 0, 32'hFFFF_FFFF, 64'h7FFF_FFFF_FFFF_FF00,
              REASON_MAX_NOTIONAL, "largest notional", txn);

    step("tick sizes");
    new_order(0, 0, env.instrument_id(13), 0, 1, 2500, REASON_NONE, "multiple of 25", txn);
    new_order(0, 0, env.instrument_id(13), 0, 1, -2525, REASON_NONE, "negative multiple of 25",
              txn);
    new_order(0, 0, env.instrument_id(13), 0, 1, 2510, REASON_TICK_SIZE, "not a multiple of 25",
              txn);
    new_order(0, 0, env.instrument_id(14), 0, 1, 96 * 7, REASON_NONE, "multiple of 96", txn);
    new_order(0, 0, env.instrument_id(14), 0, 1, 48 * 7, REASON_TICK_SIZE, "half tick of 96", txn);
    new_order(0, 0, env.instrument_id(14), 0, 1, 32 * 9, REASON_NONE, "three thirty-twos", txn);
    new_order(0, 0, env.instrument_id(14), 0, 1, 32 * 10, REASON_TICK_SIZE, "ten thirty-twos", txn);
    new_order(0, 0, env.instrument_id(19), 1, 1, 1, REASON_NONE, "tick of one", txn);
    new_order(0, 0, env.instrument_id(0), 0, 1, 150, REASON_TICK_SIZE, "tick of 100", txn);
    new_order(0, 0, env.instrument_id(0), 0, 1, 0, REASON_NONE, "zero price", txn);

    step("reference prices and the collar");
    new_order(0, 0, env.instrument_id(15), 0, 1, 1000, REASON_NO_REFERENCE, "no reference", txn);
    env.send_reference(15, 1000);
    env.send_reference(16, 100000);
    env.wait_cycles(60);
    new_order(0, 0, env.instrument_id(15), 0, 1, 1000, REASON_NONE, "fresh reference", txn);
    new_order(0, 0, env.instrument_id(16), 0, 1, 101000, REASON_NONE, "collar upper bound", txn);
    new_order(0, 0, env.instrument_id(16), 1, 1, 99000, REASON_NONE, "collar lower bound", txn);
    new_order(0, 0, env.instrument_id(16), 0, 1, 101100, REASON_PRICE_COLLAR, "above the collar",
              txn);
    new_order(0, 0, env.instrument_id(16), 1, 1, 98900, REASON_PRICE_COLLAR, "below the collar",
              txn);
    env.send_reference(16, -100000);
    env.wait_cycles(60);
    new_order(0, 0, env.instrument_id(16), 1, 1, -101000, REASON_NONE, "negative reference bound",
              txn);
    new_order(0, 0, env.instrument_id(16), 1, 1, -101100, REASON_PRICE_COLLAR, "negative reference",
              txn);
    env.send_reference(15, 0, 1);
    env.wait_cycles(60);
    new_order(0, 0, env.instrument_id(15), 0, 1, 1000, REASON_NO_REFERENCE, "cleared reference",
              txn);

    // Wait well past the 5,000 ns age limit (about 1,950 cycles) since instrument 16 was updated
    step("stale reference");
    age_cycles = 2400;
    env.wait_cycles(int'(age_cycles));
    new_order(0, 0, env.instrument_id(16), 1, 1, -101100, REASON_STALE_REFERENCE,
              "stale before collar", txn);
    env.send_reference(16, -100000);
    env.wait_cycles(60);
    new_order(0, 0, env.instrument_id(16), 1, 1, -100000, REASON_NONE, "refreshed reference", txn);

    step("cancels skip the static checks");
    new_order(0, 1, env.instrument_id(12), 0, 400, 1000, REASON_NONE, "order to halt", resting);
    entry = env.open_instrument();
    entry.halted = 1;
    entry.max_quantity = 10;
    env.stage_instrument(12, entry);
    env.commit_and_settle();
    expect_order(0, replace_of(0, resting, 300, 1000), REASON_HALTED, "replace on halted", txn);
    expect_order(0, cancel_of(0, resting), REASON_NONE, "cancel on halted", txn);
    env.finish_checks();
  endtask
endclass

// Matching and pending rules, field checks and the reason priority
class szp_test_order_rules extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    szp_txn txn;
    szp_txn first;
    szp_txn second;
    order_rec_t rec;
    u64_t coid;
    venue_off();
    bring_up(8, 8);
    limit_account(7, unlimited(), unlimited(), unlimited(), unlimited(), unlimited(), 0);
    env.commit_and_settle();

    step("field checks");
    rec = env.clients[0].new_order(0, env.instrument_id(0), 2, 10, 1000, coid);
    expect_order(0, rec, REASON_BAD_FIELD, "side 2", txn);
    rec = env.clients[0].new_order(0, env.instrument_id(0), 0, 10, 1000, coid);
    rec.tif = 4;
    expect_order(0, rec, REASON_BAD_FIELD, "tif 4", txn);
    rec = env.clients[0].new_order(0, env.instrument_id(0), 0, 0, 1000, coid);
    expect_order(0, rec, REASON_BAD_FIELD, "quantity 0", txn);
    rec = env.clients[0].new_order(env.num_accounts, env.instrument_id(0), 0, 0, 1000, coid);
    expect_order(0, rec, REASON_BAD_FIELD, "field before account", txn);
    rec = env.clients[0].new_order(0, env.instrument_id(0), 0, 10, 1000, coid);
    rec.tif = 3;
    expect_order(0, rec, REASON_NONE, "tif 3", txn);

    step("accounts and instruments");
    new_order(0, env.num_accounts, env.instrument_id(0), 0, 10, 1000, REASON_UNKNOWN_ACCOUNT,
              "account out of range", txn);
    new_order(0, 16'hFFFF, env.instrument_id(0), 0, 10, 1000, REASON_UNKNOWN_ACCOUNT,
              "account FFFF", txn);
    new_order(0, 7, env.instrument_id(0), 0, 10, 1000, REASON_UNKNOWN_ACCOUNT, "disabled account",
              txn);
    new_order(0, 0, 64'h0BAD_0001, 0, 10, 1000, REASON_UNKNOWN_INSTRUMENT, "unknown instrument",
              txn);

    step("duplicate and unknown COIDs");
    new_order(0, 0, env.instrument_id(1), 0, 100, 1000, REASON_NONE, "first order", first);
    rec = env.clients[0].make(TYPE_NEW, first.order().coid, 0, env.instrument_id(1), 0, 10, 1000);
    expect_order(0, rec, REASON_DUPLICATE_COID, "duplicate", txn);
    rec = env.clients[0].make(TYPE_NEW, first.order().coid, 0, 64'h0BAD_0002, 0, 10, 1000);
    expect_order(0, rec, REASON_UNKNOWN_INSTRUMENT, "unknown instrument before duplicate", txn);
    rec = env.clients[0].make(TYPE_CANCEL, 64'hDEAD, 0, env.instrument_id(1), 0, 0, 0);
    expect_order(0, rec, REASON_UNKNOWN_ORDER, "cancel of unknown", txn);
    rec = env.clients[0].make(TYPE_REPLACE, 64'hDEAD, 0, env.instrument_id(1), 0, 10, 1000);
    expect_order(0, rec, REASON_UNKNOWN_ORDER, "replace of unknown", txn);

    step("mismatches");
    rec = cancel_of(0, first);
    rec.account = 1;
    expect_order(0, rec, REASON_ORDER_MISMATCH, "cancel with other account", txn);
    rec = cancel_of(0, first);
    rec.instrument = env.instrument_id(2);
    expect_order(0, rec, REASON_ORDER_MISMATCH, "cancel with other instrument", txn);
    rec = cancel_of(0, first);
    rec.side = 1;
    expect_order(0, rec, REASON_ORDER_MISMATCH, "cancel with other side", txn);
    rec = replace_of(0, first, 50, 1000);
    rec.side = 1;
    expect_order(0, rec, REASON_ORDER_MISMATCH, "replace with other side", txn);

    step("pending rules");
    expect_order(0, replace_of(0, first, 150, 1000), REASON_NONE, "replace", txn);
    expect_order(0, replace_of(0, first, 160, 1000), REASON_REPLACE_PENDING, "second replace", txn);
    expect_order(0, cancel_of(0, first), REASON_NONE, "cancel while replace pending", txn);
    expect_order(0, cancel_of(0, first), REASON_CANCEL_PENDING, "second cancel", txn);
    expect_order(0, replace_of(0, first, 170, 1000), REASON_CANCEL_PENDING,
                 "replace while cancel pending", txn);
    report(0, EXEC_CANCEL_REJECTED, first);
    report(0, EXEC_REPLACED, first);
    expect_order(0, replace_of(0, first, 120, 1100), REASON_NONE, "replace after answers", txn);
    report(0, EXEC_REPLACE_REJECTED, first);

    step("quantity below filled");
    report(0, EXEC_PARTIAL_FILL, first, 60, 1000);
    expect_order(0, replace_of(0, first, 60, 1000), REASON_QTY_BELOW_FILLED, "replace to filled",
                 txn);
    expect_order(0, replace_of(0, first, 20, 1000), REASON_QTY_BELOW_FILLED, "replace below filled",
                 txn);
    expect_order(0, replace_of(0, first, 61, 1000), REASON_NONE, "replace above filled", txn);
    report(0, EXEC_REPLACED, first);
    report(0, EXEC_FILL, first, 1, 1000);
    expect_order(0, cancel_of(0, first), REASON_UNKNOWN_ORDER, "cancel of a filled order", txn);

    step("COID free again after the order ends");
    rec = env.clients[0].make(TYPE_NEW, first.order().coid, 0, env.instrument_id(1), 1, 5, 1000);
    expect_order(0, rec, REASON_NONE, "COID reused", second);
    expect_order(0, cancel_of(0, second), REASON_NONE, "cancel of reused COID", txn);
    report(0, EXEC_CANCELLED, second);
    env.finish_checks();
  endtask
endclass

// Every exposure limit at its bound and one past it
class szp_test_exposure_rejects extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    szp_txn txn;
    szp_txn buy;
    szp_txn sell;
    szp_instrument_entry entry;
    longint big = unlimited();
    venue_off();
    bring_up(8, 8);

    step("limits per account");
    limit_account(1, 100_000, big, big, big, big);
    limit_account(2, big, 100_000, big, big, big);
    limit_account(3, big, big, 150_000, big, big);
    limit_account(4, big, big, big, 150_000, big);
    limit_account(5, big, big, big, big, 200_000);
    entry = env.open_instrument();
    entry.max_long = 100;
    entry.max_short = 80;
    env.stage_instrument(6, entry);
    env.commit_and_settle();

    step("open buy and open sell");
    new_order(0, 1, env.instrument_id(0), 0, 60, 1000, REASON_NONE, "open buy 60000", txn);
    new_order(0, 1, env.instrument_id(1), 0, 40, 1000, REASON_NONE, "open buy at the limit", txn);
    new_order(0, 1, env.instrument_id(2), 0, 1, 100, REASON_OPEN_BUY_LIMIT, "open buy over", txn);
    new_order(0, 1, env.instrument_id(2), 1, 1, 100, REASON_NONE, "sell unaffected", txn);
    new_order(0, 2, env.instrument_id(0), 1, 100, 1000, REASON_NONE, "open sell at the limit", txn);
    new_order(0, 2, env.instrument_id(0), 1, 1, 100, REASON_OPEN_SELL_LIMIT, "open sell over", txn);

    step("net long with a fill");
    new_order(0, 3, env.instrument_id(0), 0, 100, 1000, REASON_NONE, "buy 100000", buy);
    report(0, EXEC_PARTIAL_FILL, buy, 50, 1000);
    new_order(0, 3, env.instrument_id(1), 0, 50, 1000, REASON_NONE, "net long at the limit", txn);
    new_order(0, 3, env.instrument_id(1), 0, 1, 100, REASON_NET_LONG_LIMIT, "net long over", txn);

    step("net short with a fill");
    new_order(0, 4, env.instrument_id(0), 1, 100, 1000, REASON_NONE, "sell 100000", sell);
    report(0, EXEC_FILL, sell, 100, 1000);
    new_order(0, 4, env.instrument_id(1), 1, 50, 1000, REASON_NONE, "net short at the limit", txn);
    new_order(0, 4, env.instrument_id(1), 1, 1, 100, REASON_NET_SHORT_LIMIT, "net short over", txn);
    new_order(0, 4, env.instrument_id(1), 0, 1, 100, REASON_NONE, "buy unaffected by net short",
              txn);

    step("gross");
    new_order(0, 5, env.instrument_id(0), 0, 100, 1000, REASON_NONE, "buy for gross", buy);
    report(0, EXEC_FILL, buy, 100, 1000);
    new_order(0, 5, env.instrument_id(1), 1, 60, 1000, REASON_NONE, "sell for gross", sell);
    new_order(0, 5, env.instrument_id(2), 0, 40, 1000, REASON_NONE, "gross at the limit", txn);
    new_order(0, 5, env.instrument_id(2), 1, 1, 100, REASON_GROSS_LIMIT, "gross over", txn);

    step("positions");
    new_order(0, 6, env.instrument_id(6), 0, 60, 1000, REASON_NONE, "long 60 open", buy);
    report(0, EXEC_FILL, buy, 60, 1000);
    new_order(0, 6, env.instrument_id(6), 0, 40, 1000, REASON_NONE, "long at the limit", txn);
    new_order(0, 6, env.instrument_id(6), 0, 1, 1000, REASON_POSITION_LONG_LIMIT, "long over", txn);
    new_order(0, 6, env.instrument_id(6), 1, 140, 1000, REASON_NONE, "short 80 beyond the long",
              txn);
    new_order(0, 6, env.instrument_id(6), 1, 1, 1000, REASON_POSITION_SHORT_LIMIT, "short over",
              txn);

    step("priority among exposure reasons");
    limit_account(1, 100_000, big, 50_000, big, 10);
    env.commit_and_settle();
    new_order(0, 1, env.instrument_id(3), 0, 1, 100, REASON_OPEN_BUY_LIMIT,
              "open buy before net and gross", txn);
    new_order(0, 1, env.instrument_id(3), 1, 1, 100, REASON_GROSS_LIMIT, "gross on the sell side",
              txn);
    env.finish_checks();
  endtask
endclass

// Execution reports of every type and every flagged case
class szp_test_exec_reports extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // A report takes effect at its ledger stage, so wait past it before looking at the interrupt
  task check_interrupt(bit expected, string what);
    logic [31:0] status;
    env.wait_cycles(24);
    env.read(REG_IRQ_STATUS, status);
    if ((status != 0) != expected || env.misc.irq !== expected) begin
      szp_tb_log::error(
          $sformatf(
          "%s: IRQ_STATUS %08h and irq %b, expected %0d", what, status, env.misc.irq, expected));
    end
  endtask

  task clear_interrupt();
    logic [31:0] status;
    env.read(REG_IRQ_STATUS, status);
    env.write(REG_IRQ_STATUS, status);
    check_interrupt(0, "after clearing");
  endtask

  // A report with a sequence number the stream does not expect
  function exec_rec_t stray_report(logic [7:0] msg_type, szp_txn order);
    exec_rec_t rec = env.report_for(0, msg_type, order, 1, 1000);
    env.venues[0].next_seq--;
    rec.seq_num = rec.seq_num + 1000;
    return rec;
  endfunction

  task run();
    szp_txn txn;
    szp_txn order;
    szp_txn other;
    exec_rec_t rec;
    szp_tb_packet packet;
    venue_off();
    bring_up(8, 8);
    env.write(REG_IRQ_MASK, 32'hFFFF_FFFF);

    step("acknowledge, partial fills and the final fill");
    new_order(0, 0, env.instrument_id(0), 0, 100, 1000, REASON_NONE, "order", order);
    report(0, EXEC_ACK, order);
    report(0, EXEC_PARTIAL_FILL, order, 30, 1000);
    report(0, EXEC_PARTIAL_FILL, order, 30, 900);
    report(0, EXEC_FILL, order, 40, 1100);
    check_interrupt(0, "before any flagged report");
    step("late fill and reports on a finished order");
    report(0, EXEC_FILL, order, 5, 1000);
    check_interrupt(1, "after a late fill");
    clear_interrupt();
    env.write(REG_IRQ_MASK, 32'd0);
    report(0, EXEC_CANCELLED, order);
    env.wait_cycles(24);
    if (env.misc.irq !== 1'b0) szp_tb_log::error("irq high with every source masked");
    env.write(REG_IRQ_MASK, 32'hFFFF_FFFF);
    check_interrupt(1, "after unmasking");
    clear_interrupt();
    report(0, EXEC_ACK, order);

    step("cancel acknowledgement and venue reject");
    new_order(0, 1, env.instrument_id(1), 1, 50, 2000, REASON_NONE, "order to cancel", order);
    expect_order(0, cancel_of(0, order), REASON_NONE, "cancel", txn);
    report(0, EXEC_CANCELLED, order);
    new_order(0, 1, env.instrument_id(1), 0, 50, 2000, REASON_NONE, "order to reject", order);
    report(0, EXEC_REJECTED, order);
    new_order(0, 1, env.instrument_id(2), 0, 50, 2000, REASON_NONE, "order cancelled unasked",
              order);
    report(0, EXEC_PARTIAL_FILL, order, 10, 2000);
    report(0, EXEC_CANCELLED, order);

    step("overfill");
    new_order(0, 2, env.instrument_id(0), 0, 20, 1000, REASON_NONE, "order to overfill", order);
    report(0, EXEC_PARTIAL_FILL, order, 5, 1000);
    report(0, EXEC_FILL, order, 25, 1000);

    step("unexpected answers");
    new_order(0, 3, env.instrument_id(0), 1, 20, 1000, REASON_NONE, "order", order);
    report(0, EXEC_REPLACED, order);
    report(0, EXEC_REPLACE_REJECTED, order);
    report(0, EXEC_CANCEL_REJECTED, order);

    step("reports that match no order");
    rec = env.report_for(0, EXEC_FILL, order, 7, 1500);
    rec.generation = rec.generation + 1;
    send_exec(0, rec);
    rec = env.report_for(0, EXEC_PARTIAL_FILL, order, 3, 1500);
    rec.coid = rec.coid + 1000;
    send_exec(0, rec);
    rec = env.report_for(0, EXEC_FILL, order, 3, 1500);
    rec.account = 4;
    send_exec(0, rec);
    rec = env.report_for(0, EXEC_CANCELLED, order);
    rec.handle = rec.handle + 1;
    send_exec(0, rec);
    rec = env.report_for(0, EXEC_ACK, order);
    rec.coid = 64'h7777;
    send_exec(0, rec);
    rec = env.report_for(0, EXEC_FILL, order, 9, 1200);
    rec.handle = 16'(env.num_handles - 1);
    rec.side = 1;
    rec.instrument = env.instrument_id(5);
    send_exec(0, rec);

    // Malformed reports carry a wrong sequence number too, so the expected number stays put
    step("malformed reports");
    rec = stray_report(EXEC_FILL, order);
    packet = szp_tb_packet::from_image(rec);
    packet.keep[3] = 8'h7F;
    env.exec_drivers[0].send(packet);
    send_exec(0, stray_report(8'h28, order));
    send_exec(0, stray_report(EXEC_ACK - 1, order));
    rec = stray_report(EXEC_FILL, order);
    rec.session = 8'd3;
    send_exec(0, rec);
    packet = szp_tb_packet::from_image(stray_report(EXEC_FILL, order), 4);
    env.exec_drivers[0].send(packet);
    env.wait_quiet(8);
    packet = szp_tb_packet::from_image(stray_report(EXEC_FILL, order), 9);
    env.exec_drivers[0].send(packet);
    env.wait_quiet(8);
    send_exec(0, stray_report(EXEC_FILL, order));
    report(0, EXEC_FILL, order, 20, 1000);
    env.finish_checks();
  endtask
endclass
