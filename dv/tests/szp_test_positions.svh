// Positions table churn

// Pairs with way-0 rows of their own open and close at the full rate of one session. New orders
// lean against their pair's position and open quantity, so that fills close positions.
class szp_test_positions_churn extends szp_test;
  bit seen_freed[u64_t];
  bit held[u64_t];
  int opened;
  int freed;
  int reopened;
  bit done;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // Follow the model's entries to count frees and reopened pairs
  task follow_entries();
    while (!done) begin
      u64_t gone[$];
      foreach (held[key]) if (!env.model.entries.exists(key)) gone.push_back(key);
      foreach (gone[k]) begin
        held.delete(gone[k]);
        seen_freed[gone[k]] = 1;
        freed++;
      end
      foreach (env.model.entries[key]) begin
        if (!held.exists(key)) begin
          held[key] = 1;
          opened++;
          if (seen_freed.exists(key)) reopened++;
        end
      end
      env.wait_cycles(1);
    end
  endtask

  // Send a share of new orders to pairs that hold a position, and turn every new order to the
  // side that brings its pair back to flat
  function order_rec_t lean(order_rec_t rec, int close_percent);
    szp_tb_client client = env.clients[0];
    u64_t positioned[$];
    u64_t key;
    wide_t open = 0;
    int side = int'(rec.side);
    if ($urandom_range(99) < close_percent) begin
      foreach (env.model.entries[pair])
        if (env.model.entries[pair].position != 0) positioned.push_back(pair);
      if (positioned.size() > 0) begin
        key = positioned[$urandom_range(positioned.size() - 1)];
        rec.account = ACCOUNT_FIELD_W'(key >> 32);
        rec.instrument = u64_t'(key[31:0]);
      end
    end
    key = szp_gate_model::entry_key(int'(rec.account), rec.instrument);
    if (env.model.entries.exists(key)) begin
      szp_model_entry entry = env.model.entries[key];
      open = entry.position + entry.open_buy_qty - entry.open_sell_qty;
    end
    if (open != 0) side = open > 0 ? int'(SIDE_SELL) : int'(SIDE_BUY);
    rec.side = 8'(side);
    if (client.sent.size() > 0 && client.sent[$].coid == rec.coid) begin
      client.sent[$].account = int'(rec.account);
      client.sent[$].instrument = rec.instrument;
      client.sent[$].side = side;
    end
    return rec;
  endfunction

  // Random records with leaning new orders, at the pace of the venue's answers
  task churn(int records);
    for (int sent = 0; sent < records; sent++) begin
      order_rec_t rec = env.clients[0].random_record();
      if (rec.msg_type == TYPE_NEW) rec = lean(rec, 50);
      env.clients[0].send(rec);
      while (env.order_drivers[0].queue.size() > 4 || env.exec_drivers[0].queue.size() > 8)
        env.wait_cycles(1);
      if (sent % 1000 == 999) step($sformatf("%0d records sent, %0d pairs freed", sent + 1, freed));
    end
  endtask

  task run();
    int records = 6000;
    int accounts = 8;
    int rows = env.num_handles / 4;
    bit taken[int];
    u64_t chosen[$];
    void'($value$plusargs("records=%d", records));
    bring_up(accounts, 256);

    // Pick instruments whose pairs with every account take way-0 rows no other pair takes
    for (int index = 0; index < 256 && chosen.size() < 16; index++) begin
      u64_t id = env.instrument_id(index);
      int pair_rows[$];
      bit clash = 0;
      for (int account = 0; account < accounts; account++) begin
        int row = szp_model_hash::row(szp_model_hash::pair_key(account, id), 0, rows);
        if (taken.exists(row)) clash = 1;
        foreach (pair_rows[k]) if (pair_rows[k] == row) clash = 1;
        pair_rows.push_back(row);
      end
      if (clash) continue;
      foreach (pair_rows[k]) taken[pair_rows[k]] = 1;
      chosen.push_back(id);
    end
    if (chosen.size() < 16) szp_tb_log::error("fewer than 16 instruments with rows of their own");
    env.clients[0].instruments = chosen;

    // Open pairs with new orders and late fills, close them with cancels, rejects and fills
    env.clients[0].quantity_max = 1;
    env.clients[0].cancel_percent = 35;
    env.clients[0].replace_percent = 5;
    env.clients[0].duplicate_percent = 0;
    env.clients[0].bad_field_percent = 0;
    env.venues[0].reject_percent = 10;
    env.venues[0].fill_percent = 50;
    env.venues[0].partial_percent = 0;
    env.venues[0].unsolicited_percent = 100;
    env.venues[0].cancel_reject_percent = 0;
    env.venues[0].late_fill_percent = 2;
    env.venues[0].overfill_percent = 0;
    env.venues[0].delay_min = 4;
    env.venues[0].delay_max = 40;

    step($sformatf("%0d records on %0d pairs of %0d instruments", records, accounts * chosen.size(),
                   chosen.size()));
    done = 0;
    fork
      follow_entries();
    join_none
    churn(records);
    env.wait_quiet();
    done = 1;
    env.wait_cycles(2);
    step($sformatf("%0d entries opened, %0d freed, %0d pairs opened again after a free", opened,
                   freed, reopened));
    step($sformatf("%0d fills on new pairs could have found the table full, %0d did",
                   env.model.free_fills, env.model.free_fills_full));
    expect_reached(freed >= records / 10, "pairs freed at a tenth of the record rate");
    expect_reached(reopened >= records / 20, "freed pairs opened again");
    if (env.board.capacity_rejects != 0) begin
      szp_tb_log::error($sformatf("%0d capacity rejects with %0d pairs", env.board.capacity_rejects,
                                  accounts * chosen.size()));
    end
    env.finish_checks();
  endtask
endclass

// Unattributed fills on pairs that share both rows of the positions table, until a fill finds the
// two buckets and the stash taken, then again after one of the pairs is closed
class szp_test_positions_fill_stash extends szp_test;
  localparam int GROUP = 14;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // Instrument IDs whose pairs with account 0 share both rows
  task find_pairs(ref u64_t group[$]);
    int rows = env.num_handles / 4;
    u64_t base = 64'h2000_0000;
    int target = szp_model_hash::row(szp_model_hash::pair_key(0, base), 0, rows);
    u64_t by_row[int][$];
    longint tried = 0;
    group.delete();
    for (u64_t id = base; group.size() == 0; id++) begin
      logic [95:0] key = szp_model_hash::pair_key(0, id);
      int row;
      tried++;
      if (szp_model_hash::row(key, 0, rows) != target) continue;
      row = szp_model_hash::row(key, 1, rows);
      by_row[row].push_back(id);
      if (by_row[row].size() == GROUP) group = by_row[row];
    end
    step($sformatf("%0d pairs share way 0 row %0d and one way 1 row, %0d candidates hashed", GROUP,
                   target, tried));
  endtask

  // Send a fill that matches no order and wait until it is applied
  task stray_fill(u64_t instrument, int side, int index);
    send_exec(0, szp_tb_records::report(EXEC_FILL, 0, env.venues[0].next_seq++,
                                        (u64_t'(7) << 56) + u64_t'(index), 0, instrument, side, 0,
                                        0, 1, 100));
  endtask

  function bit held(u64_t instrument);
    return env.model.entries.exists(szp_gate_model::entry_key(0, instrument));
  endfunction

  task run();
    u64_t group[$];
    int full_before;
    int free_before;
    int taken = 0;
    szp_txn txn;
    venue_off();
    bring_up(8, 8);
    find_pairs(group);

    step("fills on twelve pairs of the group, one at a time");
    free_before = env.model.free_fills;
    for (int k = 0; k < szp_gate_model::KEY_PLACES; k++) begin
      stray_fill(group[k], 0, k);
      if (held(group[k])) taken++;
    end
    step($sformatf("%0d pairs took an entry, %0d of them where the table could have been full",
                   taken, env.model.free_fills - free_before));
    expect_reached(taken == szp_gate_model::KEY_PLACES, "the two buckets and the stash taken");
    expect_reached(env.model.free_fills > free_before, "a fill free to find the table full");

    step("a fill on the thirteenth pair finds the table full");
    full_before = env.model.anomaly_kinds[ANOMALY_POSITION_FULL];
    stray_fill(group[12], 0, 12);
    expect_reached(env.model.anomaly_kinds[ANOMALY_POSITION_FULL] == full_before + 1,
                   "the thirteenth pair refused");

    step("a sell fill closes the first pair, and the thirteenth takes its place");
    stray_fill(group[0], 1, 13);
    expect_reached(!held(group[0]), "the first pair freed");
    env.wait_cycles(40);
    stray_fill(group[12], 0, 14);
    expect_reached(held(group[12]), "the thirteenth pair held");

    step("the fourteenth pair finds the table full again");
    full_before = env.model.anomaly_kinds[ANOMALY_POSITION_FULL];
    stray_fill(group[13], 0, 15);
    expect_reached(env.model.anomaly_kinds[ANOMALY_POSITION_FULL] == full_before + 1,
                   "the fourteenth pair refused");

    step("an order on the fourteenth pair is refused as well");
    env.stage_instrument(8, env.open_instrument());
    env.commit_and_settle();
    env.insert_instrument(group[13], 8);
    new_order(0, 0, group[13], 0, 1, 100, REASON_CAPACITY_POSITIONS, "order on the fourteenth pair",
              txn);
    env.finish_checks();
  endtask
endclass

// Positions readbacks while client records arrive with idle cycles inside them. A record whose
// last beat is late is shown for the next slot but may not come, and a readback that takes that
// slot must still read its own pair's rows.
class szp_test_positions_readback_bubbles extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    int records = 1500;
    int bubbles = 50;
    int account;
    u64_t instrument;
    u64_t key;
    szp_txn txn;
    int reads = 0;
    bit done = 0;
    void'($value$plusargs("records=%d", records));
    void'($value$plusargs("bubbles=%d", bubbles));
    bring_up(8, 8);

    // Open one order on a pair that the traffic never names
    account = env.clients[0].accounts[$];
    for (int session = 0; session < env.active_sessions; session++) begin
      void'(env.clients[session].accounts.pop_back());
    end
    instrument = env.clients[0].instruments[0];
    key = szp_gate_model::entry_key(account, instrument);
    step($sformatf("open order on account %0d, instrument %0d, with the venue silent", account,
                   instrument));
    venue_off();
    new_order(0, account, instrument, int'(SIDE_BUY), 10, env.clients[0].random_price(), 0,
              "order on the read pair", txn);
    env.wait_quiet();
    for (int session = 0; session < env.num_sessions; session++) env.venues[session].enabled = 1;
    env.clients[0].sent.delete();
    if (!env.model.entries.exists(key)) szp_tb_log::error("the model holds no entry for the read pair");

    step($sformatf("%0d records on %0d sessions with %0d%% idle beats, reading the pair throughout",
                   records, env.active_sessions, bubbles));
    fork
      begin
        env.random_traffic(env.active_sessions, records, 0, bubbles);
        done = 1;
      end
      while (!done) begin
        bit hit;
        logic [LIMIT_ENTRY_W-1:0] data;
        env.read_row(1, account, instrument, 12, hit, data);
        reads++;
        if (!env.model.entries.exists(key)) begin
          szp_tb_log::error("the model lost the entry of the read pair");
          break;
        end
        if (!hit || wide_t'(data[127:64]) != env.model.entries[key].open_buy_qty
            || wide_t'($signed(data[63:0])) != env.model.entries[key].position) begin
          szp_tb_log::error($sformatf(
                            "readback %0d at cycle %0d: hit %0d, P %0d OB %0d, the model holds OB %0d",
                            reads, env.cycle, hit, $signed(data[63:0]), data[127:64],
                            env.model.entries[key].open_buy_qty));
        end
      end
    join
    step($sformatf("%0d readbacks of the pair during the traffic", reads));
    expect_reached(reads >= 100, "100 readbacks during the traffic");
    env.finish_checks();
  endtask
endclass
