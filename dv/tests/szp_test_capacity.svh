// Handle reuse, table capacity and churn

// Random flow long enough to reuse every handle
class szp_test_handle_reuse extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    int records = 3 * env.num_handles;
    void'($value$plusargs("records=%d", records));
    bring_up(16, 16);
    env.venues[0].fill_percent = 80;
    env.venues[0].delay_max = 120;
    env.clients[0].cancel_percent = 20;
    env.clients[0].replace_percent = 20;
    step($sformatf("%0d records over %0d handles", records, env.num_handles));
    env.random_traffic(1, records);
    env.wait_quiet();
    expect_reached(env.model.next_fresh == env.num_handles, "every fresh handle used");
    expect_reached(env.model.generation.num() == env.num_handles, "every handle allocated");
    env.finish_checks();
  endtask
endclass

// One open order on every account-instrument pair
class szp_test_positions_capacity extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    int   instruments = env.num_handles / env.num_accounts;
    int   pairs = env.num_handles;
    int   early_capacity = 0;
    u64_t coid;
    venue_off();
    env.reset_block();
    env.setup_basic(env.num_accounts, instruments);
    step($sformatf(
         "%0d orders on distinct pairs of %0d accounts and %0d instruments",
         pairs,
         env.num_accounts,
         instruments
         ));
    for (int index = 0; index < pairs; index++) begin
      env.clients[0].send(env.clients[0].new_order(
                          index % env.num_accounts,
                          env.instrument_id(
                              index / env.num_accounts
                          ),
                          index % 2,
                          1,
                          100,
                          coid
                          ));
      if (index % 2048 == 2047) begin
        step($sformatf("%0d orders sent", index + 1));
        env.wait_quiet(2);
      end
    end
    env.wait_quiet();
    foreach (env.board.reason_seen[reason]) begin
      if (reason inside {REASON_CAPACITY_ORDERS, REASON_CAPACITY_COID})
        early_capacity += env.board.reason_seen[reason];
    end
    expect_reached(early_capacity == 0, "no order or COID capacity reject");
    expect_reached(env.model.live_count >= pairs - env.model.position_reserve,
                   "orders on every pair but the reserve");
    step("one more order finds no handle or no entry");
    env.clients[0].send(env.clients[0].new_order(0, env.instrument_id(instruments), 0, 1, 100, coid
                        ));
    env.finish_checks();
  endtask
endclass

// Every order filled or cancelled, so COIDs are inserted and deleted at full rate
class szp_test_coid_churn extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    int records = 20000;
    void'($value$plusargs("records=%d", records));
    bring_up(16, 16);
    env.venues[0].reject_percent = 0;
    env.venues[0].fill_percent = 100;
    env.venues[0].partial_percent = 20;
    env.venues[0].delay_min = 4;
    env.venues[0].delay_max = 60;
    env.venues[0].late_fill_percent = 0;
    env.venues[0].overfill_percent = 0;
    env.clients[0].cancel_percent = 10;
    env.clients[0].replace_percent = 5;
    env.clients[0].duplicate_percent = 3;
    env.clients[0].bad_field_percent = 0;
    step($sformatf("%0d records at full rate", records));
    env.random_traffic(1, records);
    env.wait_quiet();
    if (env.board.capacity_rejects != 0) begin
      szp_tb_log::error(
          $sformatf(
          "%0d capacity rejects in a run where every order ends", env.board.capacity_rejects));
    end
    env.finish_checks();
  endtask
endclass

// Instruments inserted at high load while the same instruments are looked up
class szp_test_instrument_eviction extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    int target = env.num_instruments - env.num_instruments / 16;
    int inserted = 8;
    int full = 0;
    int result;
    bit done = 0;
    int watched[$];
    szp_txn txn;
    void'($value$plusargs("instruments=%d", target));
    bring_up(8, 8);

    // Limits for a few indices that are inserted while orders name them
    for (int index = 0; index < 16; index++) begin
      watched.push_back(64 + index * (env.num_instruments / 32));
      env.stage_instrument(watched[index], env.open_instrument());
    end
    env.commit_and_settle();

    step($sformatf("insert up to %0d instruments while orders flow", target));
    fork
      begin
        for (int index = 8; index < env.num_instruments && inserted < target; index++) begin
          env.instrument_command(1, env.instrument_id(index), index, result);
          if (result == env.INSTR_OK) inserted++;
          else if (result == env.INSTR_FULL) full++;
          else szp_tb_log::error($sformatf("insert of index %0d: result %0d", index, result));
          if (result == env.INSTR_FULL && inserted < env.num_instruments * 3 / 4) begin
            szp_tb_log::error($sformatf("table full after %0d instruments", inserted));
          end
          if (index % 512 == 0) step($sformatf("%0d instruments inserted", inserted));
        end
        done = 1;
      end
      begin
        while (!done) begin
          env.clients[0].send(env.clients[0].random_record());
          if ($urandom_range(3) == 0) begin
            u64_t coid;
            env.clients[0].send(env.clients[0].new_order(
                                0, env.instrument_id(watched[$urandom_range(15)]), 0, 1, 100, coid
                                ));
          end
          while (env.order_drivers[0].queue.size() > 2) env.wait_cycles(1);
        end
      end
    join
    env.wait_quiet();
    step($sformatf("%0d inserted, %0d refused as full", inserted, full));
    expect_reached(inserted >= env.num_instruments / 2, "table loaded past half");

    step("orders on late instruments and after deletes");
    foreach (watched[k])
      new_order(0, 1, env.instrument_id(watched[k]), 1, 1, 100, REASON_NONE, "late instrument",
                txn);
    for (int index = 0; index < 8; index++)
      env.delete_instrument(env.instrument_id(watched[index]));
    env.delete_instrument(env.instrument_id(watched[0]), env.INSTR_NOT_FOUND);
    env.insert_instrument(env.instrument_id(watched[8]), watched[8], env.INSTR_DUPLICATE);
    for (int index = 0; index < 16; index++) begin
      new_order(0, 2, env.instrument_id(watched[index]), 0, 1, 100,
                index < 8 ? REASON_UNKNOWN_INSTRUMENT : REASON_NONE, "after deletes", txn);
    end
    env.insert_instrument(64'hFEED, env.num_instruments, env.INSTR_BAD_INDEX);
    env.finish_checks();
  endtask
endclass
