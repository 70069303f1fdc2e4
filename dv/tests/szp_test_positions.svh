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
