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
