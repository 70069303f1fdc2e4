// Per-account counter tests

class szp_test_counters_readback extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    int records = 1500;
    int accounts = 16;
    void'($value$plusargs("records=%d", records));
    bring_up(accounts, 16);

    step($sformatf("%0d random records on %0d sessions", records, env.active_sessions));
    env.random_traffic(env.active_sessions, records);
    env.wait_quiet();

    step("read the counters of every account");
    for (int account = 0; account <= accounts; account++) env.check_counters(account);
    env.check_counters(env.num_accounts);
    report_counts(accounts);

    step("read and clear, then read again");
    for (int account = 0; account <= accounts; account++) begin
      env.check_counters(account, szp_tb_env::CLEAR_COUNTERS);
      if (env.board.account_counts.exists(account)) env.board.account_counts.delete(account);
      env.check_counters(account);
    end
    env.check_counters(env.num_accounts, szp_tb_env::CLEAR_COUNTERS);

    step($sformatf("%0d more records after the clear", records / 3));
    env.random_traffic(env.active_sessions, records / 3);
    env.wait_quiet();
    for (int account = 0; account <= accounts; account++) env.check_counters(account);

    env.finish_checks();
  endtask

  function void report_counts(int accounts);
    for (int account = 0; account < accounts; account++) begin
      if (!env.board.account_counts.exists(account)) continue;
      $display("account %0d: %0d decided, %0d accepted, %0d reports, %0d fills, %0d flagged",
               account, env.board.account_counts[account][0], env.board.account_counts[account][1],
               env.board.account_counts[account][10], env.board.account_counts[account][11],
               env.board.account_counts[account][12]);
    end
  endfunction
endclass

// Counter clears that meet the updates of records in flight
class szp_test_counters_clear_race extends szp_test;
  localparam int ACCOUNT = 3;
  localparam int OFFSETS = 26;
  localparam int EARLY = 12;
  localparam int SPACING = 6;
  localparam int LEAD = 40;

  int cuts_before;
  int cuts_inside;
  int cuts_after;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    szp_txn resting;
    u64_t instrument;
    int unknown_index;
    venue_off();
    bring_up(8, 8);
    instrument = env.instrument_id(1);
    unknown_index = env.num_instruments - 1;
    env.board.counter_watch[ACCOUNT] = 1;

    step("rest an order for the fills");
    new_order(0, ACCOUNT, instrument, SIDE_BUY, 1_000_000, 1000, REASON_NONE, "resting order",
              resting);

    for (int offset = 0; offset < OFFSETS; offset++) begin
      race(offset, resting, instrument, env.instrument_id(unknown_index));
    end
    $display("clears after every record of a group %0d, inside a group %0d, before a group %0d",
             cuts_after, cuts_inside, cuts_before);
    expect_reached(cuts_inside > 0, "a clear that splits a group of records in flight");
    expect_reached(cuts_before > 0, "a clear ahead of a group");
    expect_reached(cuts_after > 0, "a clear behind a group");
    env.finish_checks();
  endtask

  // Send a group of orders and reports of one account, and clear its counters among them
  task race(int offset, szp_txn resting, u64_t instrument, u64_t unknown_instrument);
    longint centre;
    longint clear_cycle;
    longint settled;
    logic [31:0] status;
    logic [31:0] word_value;
    logic [LIMIT_ENTRY_W-1:0] cleared;
    logic [LIMIT_ENTRY_W-1:0] after;
    bit hit;
    u64_t coid;

    env.write(REG_READ_TABLE, 32'(szp_tb_env::COUNTER_TABLE));
    env.write(REG_READ_INDEX, 32'(ACCOUNT));

    // Schedule the group around its centre record
    centre = env.cycle + LEAD;
    env.send_order(0, env.clients[0].new_order(ACCOUNT, instrument, SIDE_BUY, 10, 1000, coid), 0,
                   centre - SPACING);
    env.send_order(0, env.clients[0].make(
                   TYPE_CANCEL, 64'hC000 + 64'(offset), ACCOUNT, instrument, SIDE_BUY, 0, 0), 0,
                   centre);
    env.send_order(0, env.clients[0].new_order(
                   ACCOUNT, unknown_instrument, SIDE_SELL, 10, 1000, coid), 0, centre + SPACING);
    for (int k = -1; k <= 1; k++) begin
      env.send_report(0, env.report_for(0, EXEC_PARTIAL_FILL, resting, 1, 1000), 0,
                      centre + k * SPACING);
    end
    if (env.num_sessions > 1) begin
      for (int k = -1; k <= 1; k += 2) begin
        env.send_order(1, env.clients[1].new_order(ACCOUNT, instrument, SIDE_SELL, 1, 1000, coid),
                       0, centre + k * SPACING / 2);
      end
    end

    // Clear at the offset, then read what is left once the group has settled
    env.wait_until(centre - EARLY + offset - 2);
    env.axil.write(REG_READ_CMD, 32'(szp_tb_env::CLEAR_COUNTERS), clear_cycle);
    do env.read(REG_READ_STATUS, status); while (status[0]);
    settled = env.cycle;
    if (!status[1]) szp_tb_log::error($sformatf("counter clear of account %0d missed", ACCOUNT));
    cleared = '0;
    for (int word = 0; word < szp_tb_scoreboard::COUNTER_WORDS; word++) begin
      env.read(REG_READ_DATA + 16'(4 * word), word_value);
      cleared[32*word+:32] = word_value;
    end
    env.wait_quiet();
    env.read_counters(ACCOUNT, szp_tb_env::READ_COUNTERS, hit, after);
    judge(offset, centre, clear_cycle, settled, cleared, after);
  endtask

  // Find the readback slot that splits the records as the two reads did. The readback takes a slot
  // with no order, and a report in that slot counts ahead of the clear.
  function void judge(int offset, longint centre, longint clear_cycle, longint settled,
                      logic [LIMIT_ENTRY_W-1:0] cleared, logic [LIMIT_ENTRY_W-1:0] after);
    szp_tb_count_event events[$] = env.board.counter_events[ACCOUNT];
    int unsigned early_counts[szp_tb_scoreboard::COUNTER_WORDS];
    int unsigned rest[szp_tb_scoreboard::COUNTER_WORDS];
    longint found = -1;
    int split = 0;
    int group_size = env.num_sessions > 1 ? 8 : 6;
    int group_before;
    szp_tb_count_event kept[$];
    for (longint slot = clear_cycle; slot <= settled && found < 0; slot++) begin
      bit order_in_slot = 0;
      int count_before = 0;
      early_counts = '{default: 0};
      rest = '{default: 0};
      foreach (events[k]) begin
        bit early = events[k].slot < slot || (events[k].slot == slot && events[k].exec);
        if (events[k].slot == slot && !events[k].exec) order_in_slot = 1;
        if (early) count_before++;
        foreach (events[k].words[w]) begin
          if (early) early_counts[events[k].words[w]]++;
          else rest[events[k].words[w]]++;
        end
      end
      if (order_in_slot || !same_counts(early_counts, cleared) || !same_counts(rest, after))
        continue;
      found = slot;
      split = count_before;
    end

    if (found < 0) begin
      szp_tb_log::error($sformatf(
                        "offset %0d: clear at cycle %0d, done by %0d, group centre %0d: no readback slot gives cleared %s and later %s",
                        offset,
                        clear_cycle,
                        settled,
                        centre,
                        words_text(
                            cleared
                        ),
                        words_text(
                            after
                        )
                        ));
      foreach (events[k]) begin
        $display("  record of slot %0d (%s) words %p", events[k].slot,
                 events[k].exec ? "report" : "order", events[k].words);
      end
      found = clear_cycle;
      split = 0;
      foreach (events[k]) if (events[k].slot < found) split++;
    end else begin
      $display(
          "offset %0d: clear at centre%s%0d, readback from slot %0d, %0d of %0d records before it",
          offset, clear_cycle < centre ? "-" : "+",
          clear_cycle < centre ? centre - clear_cycle : clear_cycle - centre, found, split,
          events.size());
    end

    // Place the clear against this group's own records
    group_before = split - (events.size() - group_size);
    if (group_before >= group_size) cuts_after++;
    else if (group_before <= 0) cuts_before++;
    else cuts_inside++;

    // Keep the records after the readback slot in the model's counts
    env.board.account_counts[ACCOUNT] = '{default: 0};
    for (int k = split; k < events.size(); k++) begin
      kept.push_back(events[k]);
      foreach (events[k].words[w]) env.board.account_counts[ACCOUNT][events[k].words[w]]++;
    end
    env.board.counter_events[ACCOUNT] = kept;
  endfunction

  static function bit same_counts(int unsigned counts[szp_tb_scoreboard::COUNTER_WORDS],
                                  logic [LIMIT_ENTRY_W-1:0] data);
    for (int word = 0; word < szp_tb_scoreboard::COUNTER_WORDS; word++) begin
      if (data[32*word+:32] != counts[word]) return 0;
    end
    return 1;
  endfunction

  static function string words_text(logic [LIMIT_ENTRY_W-1:0] data);
    string text = "";
    for (int word = 0; word <= 12; word++) text = {text, $sformatf(" %0d", data[32*word+:32])};
    return {"[", text.substr(1, text.len() - 1), "]"};
  endfunction
endclass
