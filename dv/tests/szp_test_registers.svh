// Register corner cases and s_ref stalls

// The outcomes of the Corner cases list of the Registers section, each checked by its response,
// the registers afterwards and the side effects it must not have
class szp_test_register_corner_cases extends szp_test_kill_base;
  localparam logic [15:0] WRITE_ONLY[5] = '{16'h0028, 16'h0108, 16'h0208, 16'h030C, 16'h050C};
  localparam int STAGE_WORDS = LIMIT_ENTRY_W / 32;
  localparam int READ_WORDS = 16;

  int checks[string];
  string case_name;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // Count a check under the current case and report a mismatch
  function void check(bit good, string text);
    checks[case_name] = checks.exists(case_name) ? checks[case_name] + 1 : 1;
    if (!good) szp_tb_log::error($sformatf("%s: %s", case_name, text));
  endfunction

  task expect_register(logic [15:0] address, logic [31:0] expected, string what,
                       logic [31:0] mask = '1);
    logic [31:0] value;
    env.read(address, value);
    check((value & mask) == (expected & mask),
          $sformatf("%s (%04h) reads %08h, expected %08h", what, address, value & mask,
                    expected & mask));
  endtask

  task expect_write(logic [15:0] address, logic [31:0] data, bit refused, string what);
    longint data_cycle;
    env.axil.expected_response = refused ? 2'b10 : 2'b00;
    env.axil.write(address, data, data_cycle);
    env.axil.expected_response = 2'b00;
    check(env.axil.last_response == (refused ? 2'b10 : 2'b00),
          $sformatf("%s answered %0d", what, env.axil.last_response));
  endtask

  // Account ledger row as the model holds it
  function logic [LIMIT_ENTRY_W-1:0] account_bits(int account);
    logic [LIMIT_ENTRY_W-1:0] bits = '0;
    szp_model_account row;
    if (!env.model.accounts.exists(account)) return bits;
    row = env.model.accounts[account];
    bits[127:0] = row.open_buy;
    bits[255:128] = row.open_sell;
    bits[383:256] = row.net;
    bits[511:384] = row.gross;
    return bits;
  endfunction

  task read_words(logic [15:0] base, output logic [LIMIT_ENTRY_W-1:0] bits);
    logic [31:0] value;
    bits = '0;
    for (int word = 0; word < STAGE_WORDS; word++) begin
      env.read(base + 16'(4 * word), value);
      bits[32*word+:32] = value;
    end
  endtask

  task expect_words(logic [15:0] base, logic [LIMIT_ENTRY_W-1:0] expected, string what);
    logic [LIMIT_ENTRY_W-1:0] bits;
    read_words(base, bits);
    for (int word = 0; word < STAGE_WORDS; word++) begin
      check(bits[32*word+:32] == expected[32*word+:32],
            $sformatf("%s word %0d reads %08h, expected %08h", what, word, bits[32*word+:32],
                      expected[32*word+:32]));
    end
  endtask

  // Version of an entry that a record of the current epoch uses, by the model
  function logic [LIMIT_ENTRY_W-1:0] model_entry(int table_select, int index);
    logic [LIMIT_ENTRY_W-1:0] value;
    u64_t epoch = env.model.epoch_at(env.cycle);
    case (table_select)
      TABLE_ACCOUNT: void'(env.model.account_limits.lookup(index, epoch, value));
      TABLE_INSTRUMENT: void'(env.model.instrument_limits.lookup(index, epoch, value));
      TABLE_SESSION: void'(env.model.session_limits.lookup(index, epoch, value));
      default: void'(env.model.global_limits.lookup(index, epoch, value));
    endcase
    return value;
  endfunction

  // Write the staging registers and a command, and wait for the command to end
  task stage_command(logic [31:0] table_select, logic [31:0] index,
                     logic [LIMIT_ENTRY_W-1:0] value, int command, int expected, string what);
    logic [31:0] status;
    int model_error = env.model.registers.stage_error(command, table_select, index, value);
    if (model_error != expected)
      szp_tb_log::error($sformatf("%s: the model gives error %0d, the test %0d", what, model_error,
                                  expected));
    env.wait_until(env.last_commit + COMMIT_LAG + STAGE_HOLD + 8);
    env.write(REG_STAGE_TABLE, table_select);
    env.write(REG_STAGE_INDEX, index);
    for (int word = 0; word < STAGE_WORDS; word++)
      env.write(REG_STAGE_DATA + 16'(4 * word), value[32*word+:32]);
    env.write(REG_STAGE_CMD, 32'(command));
    do env.read(REG_STAGE_STATUS, status); while (status[0]);
    check(int'(status[7:4]) == model_error,
          $sformatf("%s: STAGE_STATUS reads %08h, expected error %0d", what, status, model_error));
  endtask

  // Readback registers
  task start_readback(int table_select, int index, u64_t key);
    env.write(REG_READ_TABLE, 32'(table_select));
    env.write(REG_READ_INDEX, 32'(index));
    env.write(REG_READ_KEY, key[31:0]);
    env.write(REG_READ_CMD, 32'd1);
  endtask

  task wait_readback(output logic [31:0] status);
    do env.read(REG_READ_STATUS, status); while (status[0]);
  endtask

  // A read offered from cycle 0 waits through initialization and returns STATUS bit 0 as 0
  task status_during_init();
    logic [31:0] value;
    longint taken = -1;
    longint init_cycles = longint'(env.num_handles) + 4;
    bit done = 0;
    case_name = "STATUS during initialization";
    step("STATUS read offered right after reset");
    env.reset_block();
    fork
      begin
        env.axil.read(REG_STATUS, value);
        done = 1;
      end
      while (!done) begin
        @(posedge env.misc.clk);
        if (taken < 0 && !env.misc.rst && env.axil.vif.arready) taken = env.misc.cycle;
      end
    join
    step($sformatf("read taken in cycle %0d, STATUS %08h", taken, value));
    check(env.axil.last_response == 2'b00, $sformatf("read answered %0d", env.axil.last_response));
    check(taken == init_cycles, $sformatf("read taken in cycle %0d, not %0d", taken, init_cycles));
    check(!value[0], $sformatf("STATUS reads %08h", value));
  endtask

  // Bits of KILL_SESSION at and above NUM_SESSIONS are dropped by every write
  task kill_session_bits();
    logic [31:0] high = env.model.registers.session_bits(32'hFFFF_FFFF) ^ 32'hFFFF_FFFF;
    logic [31:0] status;
    bit refused;
    case_name = "KILL_SESSION bits above NUM_SESSIONS";
    step($sformatf("KILL_SESSION written %08h", high));
    wait_kill_idle();
    kill_sessions(high);
    expect_register(REG_KILL_SESSION, 32'h0, "KILL_SESSION after a write of the upper bits");
    read_status(status);
    check(!status[KILL_BUSY], $sformatf("KILL_STATUS reads %08h, a sweep started", status));
    env.wait_cycles(int'(KILL_DELAY) + 4);
    for (int session = 0; session < env.num_sessions; session++) begin
      szp_txn txn;
      new_order(session, session % 4, env.instrument_id(0), 0, 1, 1000, REASON_NONE,
                $sformatf("order on session %0d after the write", session), txn);
      check(txn != null && !txn.on_reject_port, $sformatf("session %0d was killed", session));
    end

    step($sformatf("KILL_SESSION written %08h kills session 0 alone", high | 32'h1));
    kill_sessions(high | 32'h1);
    read_status(status);
    check(status[KILL_BUSY], $sformatf("KILL_STATUS reads %08h after a session kill", status));

    // Writes while the sweep runs: 1 over 1 with the upper bits is no release, 0 is one
    refused = env.model.registers.session_release(32'h1, high | 32'h1);
    kill_sessions(high | 32'h1, refused, 1);
    check(env.axil.last_response == 2'b00,
          $sformatf("rewrite of bit 0 while busy answered %0d", env.axil.last_response));
    refused = env.model.registers.session_release(32'h1, high);
    kill_sessions(high, refused, 1);
    check(env.axil.last_response == 2'b10,
          $sformatf("release of bit 0 while busy answered %0d", env.axil.last_response));
    read_status(status);
    expect_reached(status[KILL_BUSY], "KILL_STATUS busy through the writes of KILL_SESSION");
    expect_register(REG_KILL_SESSION, 32'h1, "KILL_SESSION after the writes while busy");
    wait_kill_done();
    expect_killed(0, 1, "order on session 0 under its kill");
    if (env.num_sessions > 1) expect_open(1, 1, "order on session 1");

    step("release with the upper bits set");
    kill_sessions(high);
    expect_register(REG_KILL_SESSION, 32'h0, "KILL_SESSION after the release");
    env.wait_cycles(int'(KILL_DELAY) + 4);
    expect_open(0, 1, "order on session 0 after the release");
  endtask

  // A read of a write-only register returns 0 and starts nothing
  task write_only_reads();
    logic [31:0] value;
    logic [15:0] watched[5] = '{REG_EPOCH_LOW, REG_STAGE_STATUS, REG_INSTR_STATUS, REG_KILL_STATUS,
                                 REG_READ_STATUS};
    logic [31:0] earlier[5];
    logic [LIMIT_ENTRY_W-1:0] staged;
    logic [31:0] status;
    szp_instrument_entry entry = env.open_instrument();
    szp_txn txn;
    int result;
    case_name = "reads of write-only registers";
    step("registers set up for every command, then the commands read");
    entry.max_quantity = 3;
    staged = entry.pack();
    env.wait_until(env.last_commit + COMMIT_LAG + STAGE_HOLD + 8);
    env.write(REG_KILL_ACCOUNT, 32'd3);
    env.write(REG_STAGE_TABLE, 32'(TABLE_INSTRUMENT));
    env.write(REG_STAGE_INDEX, 32'd3);
    for (int word = 0; word < STAGE_WORDS; word++)
      env.write(REG_STAGE_DATA + 16'(4 * word), staged[32*word+:32]);
    env.write(REG_INSTR_ID, 32'h0BAD_0777);
    env.write(REG_INSTR_INDEX, 32'd6);
    start_readback(0, 2, 0);
    wait_readback(status);
    foreach (watched[k]) env.read(watched[k], earlier[k]);

    foreach (WRITE_ONLY[k]) begin
      env.read(WRITE_ONLY[k], value);
      check(env.axil.last_response == 2'b00,
            $sformatf("read of %04h answered %0d", WRITE_ONLY[k], env.axil.last_response));
      check(value == 0, $sformatf("read of %04h returned %08h", WRITE_ONLY[k], value));
    end

    step("no command took effect");
    env.wait_cycles(int'(COMMIT_LAG) + 40);
    check(earlier[0] == 32'(env.model.committed_epoch(env.cycle)),
          $sformatf("EPOCH_LOW read %08h before the reads", earlier[0]));
    foreach (watched[k]) expect_register(watched[k], earlier[k], "status after the reads");
    expect_words(REG_READ_DATA, account_bits(2), "READ_DATA");
    expect_words(REG_STAGE_DATA, staged, "STAGE_DATA");
    new_order(0, 3, env.instrument_id(3), 0, 5, 1000, REASON_NONE,
              "order of the account in KILL_ACCOUNT on the instrument in staging", txn);
    check(txn != null && !txn.on_reject_port, "the order after the reads was rejected");
    env.commit_and_settle();
    new_order(0, 3, env.instrument_id(3), 0, 5, 1000, REASON_NONE, "order after a commit", txn);
    check(txn != null && !txn.on_reject_port, "the staged entry was written by a read");
    env.instrument_command(3, 64'h0BAD_0777, 0, result);
    check(result == env.INSTR_NOT_FOUND,
          $sformatf("instrument in INSTR_ID found with result %0d after a read of INSTR_CMD",
                    result));
  endtask

  // STAGE_TABLE keeps the whole word, and the global table has index 0 alone
  task stage_global_index();
    logic [LIMIT_ENTRY_W-1:0] pattern = '0;
    logic [LIMIT_ENTRY_W-1:0] before_global = model_entry(TABLE_GLOBAL, 0);
    logic [LIMIT_ENTRY_W-1:0] value;
    case_name = "global table at an index other than 0";
    step("STAGE_TABLE stores the whole word");
    env.wait_until(env.last_commit + COMMIT_LAG + STAGE_HOLD + 8);
    env.write(REG_STAGE_TABLE, 32'hA5A5_0003);
    expect_register(REG_STAGE_TABLE, 32'hA5A5_0003, "STAGE_TABLE");
    env.write(REG_STAGE_TABLE, 32'h8000_0001);
    expect_register(REG_STAGE_TABLE, 32'h8000_0001, "STAGE_TABLE");

    step("staging the global table at indices 1 and 5");
    pattern[95:0] = {32'h5100_0002, 32'h5100_0001, 32'd1};
    stage_command(TABLE_GLOBAL, 1, pattern, 1, 1, "write of global index 1");
    expect_words(REG_STAGE_DATA, pattern, "STAGE_DATA after the refused write");
    stage_command(TABLE_GLOBAL, 5, pattern, 2, 1, "read-back of global index 5");
    expect_words(REG_STAGE_DATA, pattern, "STAGE_DATA after the refused read-back");

    step("the global entry is unchanged after a commit");
    env.commit_and_settle();
    env.stage_read(TABLE_GLOBAL, 0, value);
    check(value == model_entry(TABLE_GLOBAL, 0) && value == before_global,
          $sformatf("global entry reads back %0h", value[31:0]));
  endtask

  // Error 3 wins over 1, 1 over 2, and the field clears only on the next STAGE_CMD write
  task stage_error_order();
    szp_instrument_entry entry = env.open_instrument();
    logic [LIMIT_ENTRY_W-1:0] bad_tick;
    logic [LIMIT_ENTRY_W-1:0] earlier;
    szp_txn txn;
    case_name = "staging error order";
    entry.max_quantity = 3;
    bad_tick = entry.pack();
    bad_tick[511:448] = 64'd2;
    earlier = model_entry(TABLE_INSTRUMENT, 2);

    step("errors that apply together");
    stage_command(32'd4, 32'(env.num_accounts), '0, 1, 3, "table 4 with an account out of range");
    stage_command(32'd7, 32'd0, bad_tick, 1, 3, "table 7 with inconsistent tick constants");
    stage_command(TABLE_INSTRUMENT, 32'(env.num_instruments), bad_tick, 1, 1,
                  "instrument out of range with inconsistent tick constants");
    stage_command(TABLE_ACCOUNT, 32'(env.num_accounts), '0, 2, 1,
                  "read-back of an account out of range");
    stage_command(TABLE_INSTRUMENT, 32'd2, bad_tick, 1, 2, "write with inconsistent tick constants");
    expect_words(REG_STAGE_DATA, bad_tick, "STAGE_DATA after error 2");

    step("the error field holds until the next STAGE_CMD write");
    env.write(REG_STAGE_TABLE, 32'(TABLE_INSTRUMENT));
    env.write(REG_STAGE_INDEX, 32'd2);
    env.write(REG_STAGE_DATA, 32'd0);
    expect_register(REG_STAGE_STATUS, 32'h20, "STAGE_STATUS after writes of the staging registers",
                    32'hF1);
    expect_write(REG_STAGE_CMD, 32'd7, 1, "unlisted STAGE_CMD");
    expect_register(REG_STAGE_STATUS, 32'h20, "STAGE_STATUS after a refused STAGE_CMD", 32'hF1);

    step("read-back with inconsistent tick constants in STAGE_DATA");
    stage_command(TABLE_INSTRUMENT, 32'd2, bad_tick, 2, 0, "read-back of instrument 2");
    expect_words(REG_STAGE_DATA, earlier, "STAGE_DATA after the read-back");
    env.commit_and_settle();
    new_order(0, 0, env.instrument_id(2), 0, 5, 1000, REASON_NONE,
              "order above the refused maximum quantity", txn);
    check(txn != null && !txn.on_reject_port, "a refused entry was written");
  endtask

  // Hit and READ_DATA change only when a readback completes
  task readback_hold();
    logic [31:0] status;
    szp_txn txn;
    case_name = "readback result held";
    step("readback of account 2 with an order open");
    new_order(0, 2, env.instrument_id(1), 0, 7, 1300, REASON_NONE, "order of account 2", txn);
    env.wait_quiet();
    start_readback(0, 2, 0);
    wait_readback(status);
    check(status[1], $sformatf("READ_STATUS reads %08h for account 2", status));
    expect_words(REG_READ_DATA, account_bits(2), "READ_DATA of account 2");

    step("READ_TABLE, READ_INDEX and READ_KEY written");
    env.write(REG_READ_TABLE, 32'd1);
    env.write(REG_READ_INDEX, 32'(env.num_accounts + 5));
    env.write(REG_READ_KEY, 32'hDEAD_BEEF);
    expect_register(REG_READ_STATUS, 32'h2, "READ_STATUS after the writes", 32'h3);
    expect_words(REG_READ_DATA, account_bits(2), "READ_DATA after the writes");

    step("a miss, then the registers written again");
    start_readback(0, env.num_accounts, 0);
    wait_readback(status);
    check(!status[1], $sformatf("READ_STATUS reads %08h for an account out of range", status));
    env.write(REG_READ_TABLE, 32'd0);
    env.write(REG_READ_INDEX, 32'd2);
    env.write(REG_READ_KEY, 32'd0);
    expect_register(REG_READ_STATUS, 32'h0, "READ_STATUS after the writes", 32'h3);

    step("READ_CMD written again while busy");
    env.write(REG_READ_CMD, 32'd1);
    env.read(REG_READ_STATUS, status);
    if (status[0]) begin
      check(!status[1], $sformatf("READ_STATUS reads %08h while busy after a miss", status));
      expect_write(REG_READ_CMD, 32'd1, 1, "READ_CMD while busy");
      env.read(REG_READ_STATUS, status);
      if (status[0])
        check(!status[1], $sformatf("READ_STATUS reads %08h after the refused READ_CMD", status));
    end else begin
      expect_reached(0, "READ_STATUS busy after READ_CMD");
    end
    wait_readback(status);
    check(status[1], $sformatf("READ_STATUS reads %08h once the readback ends", status));
    expect_words(REG_READ_DATA, account_bits(2), "READ_DATA once the readback ends");
  endtask

  task run();
    venue_off();
    status_during_init();
    env.setup_basic(4, 4);
    kill_setup();
    kill_session_bits();
    write_only_reads();
    stage_global_index();
    stage_error_order();
    readback_hold();
    foreach (checks[name]) step($sformatf("%0d checks: %s", checks[name], name));
    step($sformatf("%0d register corner cases checked", checks.size()));
    expect_reached(checks.size() == 6, "all six register corner cases");
    finish_kill_checks();
  endtask
endclass

// Bursts of reference updates sent back to back while every active session sends orders on
// instruments that need a reference price
class szp_test_reference_stalls extends szp_test;
  localparam int INSTRUMENTS = 8;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    int records = 1500;
    int bursts = 0;
    int updates = 0;
    bit done = 0;
    szp_instrument_entry entry;
    void'($value$plusargs("records=%d", records));
    bring_up(8, INSTRUMENTS);
    for (int index = 0; index < INSTRUMENTS; index++) begin
      entry = env.open_instrument();
      entry.needs_reference = 1;
      entry.collar_bps = 16'(200 * (index + 1));
      env.stage_instrument(index, entry);
    end
    env.commit_and_settle();
    for (int session = 0; session < env.active_sessions; session++) begin
      env.clients[session].price_low  = 900;
      env.clients[session].price_high = 1100;
    end

    step("first price of every instrument");
    for (int index = 0; index < INSTRUMENTS; index++) env.send_reference(index, 1000);
    env.wait_quiet();

    step($sformatf("%0d records on %0d sessions with bursts of updates", records,
                   env.active_sessions));
    fork
      begin
        env.random_traffic(env.active_sessions, records);
        done = 1;
      end
      while (!done) begin
        int burst = int'($urandom_range(8, 2));
        for (int update = 0; update < burst; update++) begin
          env.send_reference(int'($urandom_range(INSTRUMENTS - 1)),
                             950 + 10 * longint'($urandom_range(10)));
        end
        while (!env.reference_driver.idle()) @(posedge env.misc.clk);
        bursts++;
        updates += burst;
        env.wait_cycles(int'($urandom_range(30)));
      end
    join
    env.wait_quiet();
    step($sformatf("%0d updates in %0d bursts, s_ref stalled in %0d cycles (%0d with two updates waiting)",
                   updates, bursts, env.reference_input.stalls_judged,
                   env.reference_input.stalls_waiting));
    expect_reached(env.reference_input.stalls_judged > 0, "s_ref stalled");
    env.finish_checks();
  endtask
endclass
