// Per-account counter tests

class szp_test_counters_readback extends szp_test;
  localparam int COUNTER_TABLE = 3;
  localparam int READ_START = 1;
  localparam int READ_CLEAR = 2;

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
    for (int account = 0; account <= accounts; account++) check_counters(account, READ_START);
    check_counters(env.num_accounts, READ_START);

    step("read and clear, then read again");
    for (int account = 0; account <= accounts; account++) begin
      check_counters(account, READ_CLEAR);
      if (env.board.account_counts.exists(account)) env.board.account_counts.delete(account);
      check_counters(account, READ_START);
    end
    check_counters(env.num_accounts, READ_CLEAR);

    step($sformatf("%0d more records after the clear", records / 3));
    env.random_traffic(env.active_sessions, records / 3);
    env.wait_quiet();
    for (int account = 0; account <= accounts; account++) check_counters(account, READ_START);

    env.finish_checks();
  endtask

  // Read one account's counters and compare every word with the model's counts
  task check_counters(int account, int command);
    logic [31:0] status;
    logic [31:0] value;
    int unsigned want;
    bit in_range = account < env.num_accounts;
    int differences = 0;

    env.write(REG_READ_TABLE, 32'(COUNTER_TABLE));
    env.write(REG_READ_INDEX, 32'(account));
    env.write(REG_READ_CMD, 32'(command));
    do env.read(REG_READ_STATUS, status); while (status[0]);
    if (status[1] != in_range) begin
      szp_tb_log::error($sformatf("counters of account %0d: hit %0b", account, status[1]));
    end

    for (int word = 0; word < szp_tb_scoreboard::COUNTER_WORDS; word++) begin
      env.read(REG_READ_DATA + 16'(4 * word), value);
      want = in_range && env.board.account_counts.exists(account) ?
          env.board.account_counts[account][word] : 0;
      if (value != want) begin
        differences++;
        szp_tb_log::error($sformatf("counters of account %0d (command %0d): word %0d is %0d, model %0d",
                                    account, command, word, value, want));
      end
    end
    if (differences == 0 && in_range && env.board.account_counts.exists(account)) begin
      $display("account %0d: %0d decided, %0d accepted, %0d reports, %0d fills, %0d flagged", account,
               env.board.account_counts[account][0], env.board.account_counts[account][1],
               env.board.account_counts[account][10], env.board.account_counts[account][11],
               env.board.account_counts[account][12]);
    end
  endtask
endclass
