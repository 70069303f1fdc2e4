// Directed tests for coverage gaps

// Orders name each instrument while it is inserted into a loaded table, so that lookups
// meet the key in the stash and on its way through an eviction chain
class szp_test_eviction_lookup extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    int target = env.num_instruments - env.num_instruments / 16;
    int inserted = 8;
    int full = 0;
    int current = 8;
    int orders = 0;
    int result;
    bit done = 0;
    szp_txn txn;
    void'($value$plusargs("instruments=%d", target));
    venue_off();
    bring_up(8, 8);

    step($sformatf("insert up to %0d instruments, each named by orders while it goes in", target));
    fork
      begin
        for (int index = 8; index < env.num_instruments && inserted < target; index++) begin
          current = index;
          env.instrument_command(1, env.instrument_id(index), index, result);
          if (result == env.INSTR_OK) inserted++;
          else if (result == env.INSTR_FULL) full++;
          else szp_tb_log::error($sformatf("insert of index %0d: result %0d", index, result));
          if (index % 512 == 0) step($sformatf("%0d instruments inserted", inserted));
        end
        done = 1;
      end
      begin
        while (!done) begin
          u64_t coid;
          env.clients[0].send(env.clients[0].new_order(
                              orders % 8, env.instrument_id(current), orders % 2, 1, 100, coid));
          orders++;
          while (env.order_drivers[0].queue.size() > 1) env.wait_cycles(1);
        end
      end
    join
    env.wait_quiet();
    step($sformatf("%0d inserted, %0d refused as full, %0d orders", inserted, full, orders));
    expect_reached(inserted >= env.num_instruments / 2, "table loaded past half");
    expect_reached(orders >= inserted, "orders named the instruments being inserted");

    // Check that every 61st instrument is found after the inserts
    step("orders after the inserts");
    for (int index = 8; index < inserted; index += 61) begin
      u64_t coid;
      env.order(0, env.clients[0].new_order(1, env.instrument_id(index), 1, 1, 100, coid), txn);
    end
    env.finish_checks();
  endtask
endclass

// Thirteen instruments share both rows. Twelve fill the rows and the stash, and each is deleted
// and inserted again in turn while orders name all of them, so that lookups meet the keys that
// the eviction chains carry.
class szp_test_eviction_chain_lookup extends szp_test;
  localparam int GROUP = 13;
  localparam int FIRST_INDEX = 64;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // Gather instrument IDs by their way 1 row among those on one way 0 row
  task find_group(int size, u64_t base, ref u64_t group[$]);
    int rows = env.num_instruments / 4;
    int target = szp_model_hash::row(96'(base), 0, rows);
    u64_t by_row[int][$];
    longint tried = 0;
    int row;
    group.delete();
    for (u64_t id = base; group.size() == 0; id++) begin
      tried++;
      if (szp_model_hash::row(96'(id), 0, rows) != target) continue;
      row = szp_model_hash::row(96'(id), 1, rows);
      by_row[row].push_back(id);
      if (by_row[row].size() == size) group = by_row[row];
    end
    step($sformatf("%0d instrument IDs on way 0 row %0d and way 1 row %0d, %0d candidates hashed",
                   size, target, row, tried));
  endtask

  task insert(u64_t id, int index, int expected, string what);
    int result;
    env.instrument_command(1, id, index, result);
    if (result != expected)
      szp_tb_log::error($sformatf("%s: insert of %08h gives %0d, expected %0d", what, id, result,
                                  expected));
  endtask

  task run();
    int rounds = 48;
    int orders = 0;
    int result;
    bit done = 0;
    u64_t group[$];
    szp_txn txn;
    void'($value$plusargs("rounds=%d", rounds));
    venue_off();
    bring_up(8, 8);
    if (!szp_model_hash::self_check())
      szp_tb_log::error("hash functions disagree with the example hashes");

    // Keep the rows of the group clear of the instruments of the bring-up
    for (u64_t base = u64_t'(32'h2000_0000); group.size() == 0; base += u64_t'(32'h0100_0000)) begin
      find_group(GROUP, base, group);
      for (int index = 0; index < 8; index++) begin
        if (szp_model_hash::share(96'(env.instrument_id(index)), 96'(group[0]),
                                  env.num_instruments / 4))
          group.delete();
      end
    end

    // Stage limits for the group
    for (int k = 0; k < GROUP; k++) env.stage_instrument(FIRST_INDEX + k, env.open_instrument());
    env.commit_and_settle();

    // Fill both rows and the stash, then one more
    step("insert twelve instruments into two rows and the stash");
    for (int k = 0; k < GROUP - 1; k++) insert(group[k], FIRST_INDEX + k, env.INSTR_OK, "fill");
    insert(group[GROUP - 1], FIRST_INDEX + GROUP - 1, env.INSTR_FULL, "rows and stash full");
    for (int k = 0; k < GROUP; k++) begin
      new_order(0, k % 8, group[k], k % 2, 1, 100,
                k < GROUP - 1 ? REASON_NONE : REASON_UNKNOWN_INSTRUMENT, "after the fill", txn);
    end

    // Delete and insert again while orders name every instrument of the group
    step($sformatf("%0d rounds of delete and insert under orders on the group", rounds));
    fork
      begin
        for (int round = 0; round < rounds; round++) begin
          int k = round % (GROUP - 1);
          env.instrument_command(2, group[k], 0, result);
          if (result != env.INSTR_OK)
            szp_tb_log::error($sformatf("delete of %08h gives %0d", group[k], result));
          insert(group[k], FIRST_INDEX + k, env.INSTR_OK, "insert again");
          if (round % 8 == 7) step($sformatf("%0d rounds, %0d orders", round + 1, orders));
        end
        done = 1;
      end
      begin
        while (!done) begin
          u64_t coid;
          env.clients[0].send(env.clients[0].new_order(
                              orders % 8, group[orders % (GROUP - 1)], orders % 2, 1, 100, coid));
          orders++;
          while (env.order_drivers[0].queue.size() > 1) env.wait_cycles(1);
        end
      end
    join
    env.wait_quiet();
    step($sformatf("%0d orders during the rounds", orders));
    expect_reached(orders >= rounds * 4, "orders during every round");

    // Check that the group is still held and the thirteenth still refused
    step("orders on the group after the rounds");
    for (int k = 0; k < GROUP; k++) begin
      new_order(0, k % 8, group[k], k % 2, 1, 100,
                k < GROUP - 1 ? REASON_NONE : REASON_UNKNOWN_INSTRUMENT, "after the rounds", txn);
    end
    insert(group[GROUP - 1], FIRST_INDEX + GROUP - 1, env.INSTR_FULL, "still full");
    env.finish_checks();
  endtask
endclass

// Unattributed fills on new pairs take the entries that orders leave free, until one finds the
// account-instrument table full
class szp_test_positions_full_fill extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // A fill that matches no order, named by its account and instrument
  function exec_rec_t stray_fill(int pair, int accounts, longint quantity);
    return szp_tb_records::report(EXEC_FILL, 0, env.venues[0].next_seq++,
                                  (u64_t'(3) << 56) + u64_t'(pair), pair % accounts,
                                  env.instrument_id(pair / accounts), 0, 0, 0, quantity, 100);
  endfunction

  // Next pair from a candidate on whose rows fewer than eight entries in use sit, so that the
  // hash table has room for it whenever the count of entries does
  function int roomy_pair(ref int candidate, input int accounts);
    while (env.model.entries_sharing(szp_gate_model::entry_key(
               candidate % accounts, env.instrument_id(candidate / accounts)), env.cycle) >= 8)
      candidate++;
    return candidate++;
  endfunction

  task run();
    int accounts = env.num_accounts;
    int orders = env.num_handles - env.model.position_reserve;
    int instruments = (orders + 4 * env.model.position_reserve + 4 * accounts - 1) / accounts;
    int candidate = orders;
    int full_before;
    int unattributed_before;
    u64_t coid;
    szp_txn txn;
    szp_txn last;
    venue_off();
    env.reset_block();
    env.setup_basic(accounts, instruments);

    // Fill the table up to the reserve
    step($sformatf("%0d orders on distinct pairs of %0d accounts and %0d instruments", orders,
                   accounts, instruments));
    for (int pair = 0; pair < orders - 1; pair++) begin
      env.clients[0].send(env.clients[0].new_order(pair % accounts,
                                                   env.instrument_id(pair / accounts), 0, 1, 100,
                                                   coid));
      if (pair % 2048 == 2047) begin
        step($sformatf("%0d orders sent", pair + 1));
        env.wait_quiet(2);
      end
    end
    env.wait_quiet();
    new_order(0, (orders - 1) % accounts, env.instrument_id((orders - 1) / accounts), 0, 1, 100,
              REASON_NONE, "last order of the fill", last);
    env.wait_quiet();
    expect_reached(env.board.capacity_rejects == 0, "every order of the fill accepted");
    expect_reached(env.model.free_entries() == env.model.position_reserve,
                   "only the reserve left free");

    // Take the reserve with fills
    step($sformatf("unattributed fills on %0d new pairs with room in their rows",
                   env.model.position_reserve + 2));
    full_before = env.model.anomaly_kinds[ANOMALY_POSITION_FULL];
    unattributed_before = env.model.anomaly_kinds[ANOMALY_UNATTRIBUTED];
    for (int fill = 0; fill < env.model.position_reserve + 2; fill++) begin
      send_exec(0, stray_fill(roomy_pair(candidate, accounts), accounts, 1));
    end
    step($sformatf("%0d fills found the table full, %0d entries free in the model",
                   env.model.anomaly_kinds[ANOMALY_POSITION_FULL] - full_before,
                   env.model.free_entries()));
    expect_reached(env.model.anomaly_kinds[ANOMALY_UNATTRIBUTED] - unattributed_before ==
                   env.model.position_reserve + 2, "every fill unattributed");
    expect_reached(env.model.anomaly_kinds[ANOMALY_POSITION_FULL] - full_before >= 2,
                   "fills that find the table full");

    // Fills on open pairs still reach their entries
    step("a fill on an open pair, then an order on a new pair");
    send_exec(0, stray_fill(0, accounts, 2));
    new_order(0, 1, env.instrument_id(instruments - 1), 1, 1, 100, REASON_CAPACITY_POSITIONS,
              "new pair with the table full", txn);

    // A venue cancel of an order on a pair of its own frees its entry
    step("a venue cancel frees an entry, which the next fill takes");
    if (last == null) return;
    report(0, EXEC_CANCELLED, last);
    full_before = env.model.anomaly_kinds[ANOMALY_POSITION_FULL];
    send_exec(0, stray_fill(roomy_pair(candidate, accounts), accounts, 1));
    expect_reached(env.model.anomaly_kinds[ANOMALY_POSITION_FULL] == full_before,
                   "a fill takes the freed entry");
    send_exec(0, stray_fill(candidate++, accounts, 1));
    expect_reached(env.model.anomaly_kinds[ANOMALY_POSITION_FULL] == full_before + 1,
                   "the next fill on a new pair finds the table full");
    env.finish_checks();
  endtask
endclass

// COIDs of session 0 whose keys share both rows of the COID table, found from the hash functions
virtual class szp_test_coid_rows extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task find_group(int size, u64_t base, ref u64_t group[$]);
    int rows = env.num_handles / 4;
    int target = szp_model_hash::row(szp_model_hash::coid_key(0, base), 0, rows);
    u64_t by_row[int][$];
    longint tried = 0;
    int row;
    group.delete();
    for (u64_t coid = base; group.size() == 0; coid++) begin
      logic [95:0] key = szp_model_hash::coid_key(0, coid);
      tried++;
      if (szp_model_hash::row(key, 0, rows) != target) continue;
      row = szp_model_hash::row(key, 1, rows);
      by_row[row].push_back(coid);
      if (by_row[row].size() == size) group = by_row[row];
    end
    step($sformatf("%0d COIDs share way 0 row %0d and one way 1 row, %0d candidates hashed", size,
                   target, tried));
  endtask

  function int count(int reason);
    return env.board.reason_seen.exists(reason) ? env.board.reason_seen[reason] : 0;
  endfunction
endclass

// Thirteen new orders whose COIDs share both rows, one more than the rows and the stash hold
class szp_test_coid_capacity extends szp_test_coid_rows;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    u64_t group[$];
    szp_txn txn;
    int accepted = 0;
    venue_off();
    bring_up(8, 8);
    find_group(13, u64_t'(5) << 40, group);

    step("new orders on the COIDs in turn");
    foreach (group[k]) begin
      env.order(0, env.clients[0].make(TYPE_NEW, group[k], k % 8, env.instrument_id(k % 8), 0, 1,
                                       100), txn);
      if (txn != null && !txn.on_reject_port) accepted++;
    end
    step($sformatf("%0d accepted, %0d refused with CAPACITY_COID", accepted,
                   count(REASON_CAPACITY_COID)));
    expect_reached(count(REASON_CAPACITY_COID) > 0, "a CAPACITY_COID reject");

    step("a venue cancel frees a place, and a refused COID is sent again");
    foreach (env.model.orders[handle]) begin
      szp_model_order order = env.model.orders[handle];
      if (!order.live) continue;
      send_exec(0, szp_tb_records::report(EXEC_CANCELLED, 0, env.venues[0].next_seq++, order.coid,
                                          order.account, order.instrument, order.sell,
                                          order.handle, order.generation, 0, 0));
      break;
    end
    env.order(0, env.clients[0].make(TYPE_NEW, group[12], 1, env.instrument_id(1), 0, 1, 100), txn);
    env.finish_checks();
  endtask
endclass

// Orders on twelve COIDs that share both rows, filled at once and sent again, so that removals and
// inserts meet on the same slot RAMs
class szp_test_coid_collide extends szp_test_coid_rows;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    u64_t group[$];
    int rounds = 300;
    int sent = 0;
    void'($value$plusargs("rounds=%d", rounds));
    bring_up(8, 8);
    env.venues[0].reject_percent = 0;
    env.venues[0].fill_percent = 100;
    env.venues[0].partial_percent = 0;
    env.venues[0].unsolicited_percent = 0;
    env.venues[0].late_fill_percent = 0;
    env.venues[0].overfill_percent = 0;
    env.venues[0].delay_min = 4;
    env.venues[0].delay_max = 40;
    find_group(12, u64_t'(9) << 40, group);

    step($sformatf("%0d rounds of new orders on every COID of the group not live", rounds));
    for (int round = 0; round < rounds; round++) begin
      foreach (group[k]) begin
        if (env.model.live_order(0, group[k]) != null) continue;
        env.clients[0].send(env.clients[0].make(TYPE_NEW, group[k], k % 8,
                                                env.instrument_id(k % 8), k % 2, 1, 100));
        sent++;
        while (env.order_drivers[0].queue.size() > 1) env.wait_cycles(1);
      end
      env.wait_cycles(4);
      if (round % 100 == 99) step($sformatf("%0d rounds, %0d orders sent", round + 1, sent));
    end
    env.wait_quiet();
    step($sformatf("%0d orders: %0d accepted, %0d CAPACITY_COID, %0d DUPLICATE_COID", sent,
                   count(REASON_NONE), count(REASON_CAPACITY_COID), count(REASON_DUPLICATE_COID)));
    expect_reached(count(REASON_NONE) >= sent / 2, "most orders accepted");
    env.finish_checks();
  endtask
endclass

// Rounds of new orders on COIDs that share both rows, each round filling the two buckets and part
// of the stash one order at a time and then sending a burst in consecutive slots, so that new
// COIDs go to the stash one slot after another and the orders behind them meet stash places that
// accepted orders ahead of them hold
class szp_test_coid_stash extends szp_test_coid_rows;
  localparam int BURST = 5;

  // Free COIDs of every session, all in the same two rows
  u64_t pool[MAX_SESSIONS][$];

  // Live orders of the group with their session
  szp_txn live[$];
  int live_session[$];

  int paired_stash;
  int held_ahead;
  int bursts_refused;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // Add COIDs of one session that share both rows with the group of session 0
  task extend_group(int session, int size, u64_t base, int row0, int row1);
    int rows = env.num_handles / 4;
    longint tried = 0;
    for (u64_t coid = base; pool[session].size() < size; coid++) begin
      logic [95:0] key = szp_model_hash::coid_key(session, coid);
      tried++;
      if (szp_model_hash::row(key, 0, rows) != row0) continue;
      if (szp_model_hash::row(key, 1, rows) == row1) pool[session].push_back(coid);
    end
    step($sformatf("%0d COIDs of session %0d in the same rows, %0d candidates hashed", size,
                   session, tried));
  endtask

  // Live orders of the group as the model holds them
  function int live_in_rows();
    int count = 0;
    foreach (live[k]) begin
      order_rec_t out = live[k].out_image;
      if (env.model.live_order(live_session[k], out.coid) != null) count++;
    end
    return count;
  endfunction

  // End every live order of the group with a client cancel and the venue's answer
  task clear_group();
    szp_txn txn;
    foreach (live[k]) begin
      order_rec_t out = live[k].out_image;
      int session = live_session[k];
      if (env.model.live_order(session, out.coid) == null) continue;
      expect_order(session, cancel_of(session, live[k]), REASON_NONE, "cancel of a held COID",
                   txn);
      report(session, EXEC_CANCELLED, live[k]);
      pool[session].push_back(out.coid);
    end
    live.delete();
    live_session.delete();
    env.wait_cycles(300);
  endtask

  // Accept orders on the group one at a time until the rows hold a given number
  task fill_rows(int target);
    szp_txn txn;
    int tries = 0;
    while (live.size() < target) begin
      u64_t coid = pool[0].pop_front();
      if (++tries > 4 * target) begin
        szp_tb_log::error($sformatf("%0d orders of the group refused on the way to %0d live",
                                    tries - live.size(), target));
        return;
      end
      env.order(0, env.clients[0].make(TYPE_NEW, coid, live.size() % 8,
                                       env.instrument_id(live.size() % 8), 0, 1, 100), txn);
      if (txn == null) return;
      if (txn.on_reject_port) begin
        pool[0].push_back(coid);
        continue;
      end
      live.push_back(txn);
      live_session.push_back(0);
    end
  endtask

  // Orders of a burst in consecutive slots, some of them on an unknown instrument
  task burst(int round, int unknown_percent);
    int sessions = env.num_sessions;
    int stride = ((6 + sessions - 1) / sessions) * sessions;
    longint first = ((env.cycle + 40) / sessions + 1) * sessions;
    order_rec_t recs[BURST];
    int session_of[BURST];
    szp_txn txns[BURST];
    bit refused[BURST];
    int held = live_in_rows();
    int last_place = -1;
    for (int k = 0; k < BURST; k++) begin
      int session = k % sessions;
      longint slot = first + k % sessions + (k / sessions) * stride;
      bit unknown = $urandom_range(99) < unknown_percent;
      u64_t instrument = unknown ? env.instrument_id(100) : env.instrument_id(k % 8);
      u64_t coid = pool[session].pop_front();
      session_of[k] = session;
      recs[k] = env.clients[session].make(TYPE_NEW, coid, k % 8, instrument, k % 2, 1, 100);
      env.decided[session].delete(recs[k].seq_num);
      env.clients[session].send(recs[k], 0, slot - 1);
    end
    for (int k = 0; k < BURST; k++) begin
      env.wait_decision(session_of[k], recs[k].seq_num, txns[k]);
      if (txns[k] == null) return;
    end

    // Follow the burst in slot order
    for (int k = 0; k < BURST; k++) begin
      order_rec_t out = txns[k].out_image;
      bit accepted = !txns[k].on_reject_port;
      refused[k] = txns[k].on_reject_port && out.reason == REASON_CAPACITY_COID;
      if (k > 0 && txns[k].slot - txns[k-1].slot > stride) begin
        szp_tb_log::error($sformatf("burst orders %0d and %0d in slots %0d and %0d", k - 1, k,
                                    txns[k-1].slot, txns[k].slot));
      end
      if (accepted) begin
        if (k > 0 && !txns[k-1].on_reject_port && held >= 9) paired_stash++;
        held++;
        if (held == szp_gate_model::KEY_PLACES) last_place = k;
        live.push_back(txns[k]);
        live_session.push_back(session_of[k]);
      end else begin
        if (refused[k]) bursts_refused++;
        if (refused[k] && k >= 2 && refused[k-1] && last_place >= 0 && last_place < k - 1)
          held_ahead++;
        pool[session_of[k]].push_back(recs[k].coid);
      end
    end
    step($sformatf("round %0d: burst from slot %0d, %0d of the group live", round, txns[0].slot,
                   held));
  endtask

  task run();
    int rounds = 24;
    int rows = env.num_handles / 4;
    int row0;
    int row1;
    u64_t group[$];
    void'($value$plusargs("rounds=%d", rounds));
    venue_off();
    bring_up(8, 8);
    find_group(16, u64_t'(11) << 40, group);
    pool[0] = group;
    row0 = szp_model_hash::row(szp_model_hash::coid_key(0, group[0]), 0, rows);
    row1 = szp_model_hash::row(szp_model_hash::coid_key(0, group[0]), 1, rows);
    for (int session = 1; session < env.num_sessions; session++)
      extend_group(session, (BURST + env.num_sessions - 1) / env.num_sessions,
                   u64_t'(11) << 40, row0, row1);

    for (int round = 0; round < rounds; round++) begin
      int base = 8 + round % 4;
      fill_rows(base);
      burst(round, round < 8 ? 0 : 25);
      clear_group();
    end
    step($sformatf({"%0d pairs of COIDs sent to the stash in consecutive slots, %0d refusals ",
                    "of a place an order further ahead holds, %0d burst orders refused with ",
                    "CAPACITY_COID"}, paired_stash, held_ahead, bursts_refused));
    expect_reached(paired_stash > 0, "two new COIDs placed in the stash in consecutive slots");
    expect_reached(held_ahead > 0, "a stash place held by an accepted order further ahead");
    env.finish_checks();
  endtask
endclass
