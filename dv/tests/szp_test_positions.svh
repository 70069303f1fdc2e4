// Positions table churn

// Pairs with way-0 rows of their own open and close at full rate, so that every new entry and
// every removal meets way 0, position 0 of the positions table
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
    env.venues[0].fill_percent = 10;
    env.venues[0].partial_percent = 0;
    env.venues[0].unsolicited_percent = 40;
    env.venues[0].cancel_reject_percent = 0;
    env.venues[0].late_fill_percent = 5;
    env.venues[0].overfill_percent = 0;
    env.venues[0].delay_min = 4;
    env.venues[0].delay_max = 40;

    step($sformatf("%0d records on %0d pairs of %0d instruments", records, accounts * chosen.size(),
                   chosen.size()));
    done = 0;
    fork
      follow_entries();
    join_none
    env.random_traffic(1, records);
    env.wait_quiet();
    done = 1;
    env.wait_cycles(2);
    step($sformatf("%0d entries opened, %0d freed, %0d pairs opened again after a free", opened,
                   freed, reopened));
    expect_reached(freed >= records / 10, "pairs freed at a tenth of the record rate");
    expect_reached(reopened >= records / 20, "freed pairs opened again");
    if (env.board.capacity_rejects != 0) begin
      szp_tb_log::error($sformatf("%0d capacity rejects with %0d pairs", env.board.capacity_rejects,
                                  accounts * chosen.size()));
    end
    env.finish_checks();
  endtask
endclass
