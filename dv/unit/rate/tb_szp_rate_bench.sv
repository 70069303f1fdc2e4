// Rate unit testbench

module tb_szp_rate_bench #(
    parameter int NUM_SESSIONS = 4,
    parameter int NUM_ACCOUNTS = 16
);
  import szp_pkg::*;

  localparam int COMBINATIONS = 4;
  localparam longint TOKEN = 65536;
  localparam int TICK_SHIFT = 8;
  localparam int WRAP_CYCLES = 1 << 20;
  localparam int HISTORY = 64;
  localparam int MAX_EPOCHS = 4096;

  // Bucket state of the reference model
  typedef struct {
    longint level;
    longint last_tick;
    int refill;
    int burst;
  } bucket_t;

  typedef struct {
    int refill;
    int burst;
  } setting_t;

  typedef struct {
    setting_t message;
    setting_t order;
  } pair_t;

  typedef struct {
    bit present;
    bit touch;
    bit gate_cancel;
    bit is_order;
    bit use_account;
    bit other_reject;
    int session;
    int account;
    longint slot;
    int epoch;
  } record_t;

  logic clk;
  logic rst;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  szp_slot_if slot (.clk(clk));
  szp_ledger_if ledger (.clk(clk));
  szp_limit_read_if #(.INDEX_W(16)) session_limits (.clk(clk));
  szp_limit_read_if #(.INDEX_W(16)) global_limits (.clk(clk));
  szp_verdict_if verdict (.clk(clk));
  logic init_busy;

  szp_rate #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_ACCOUNTS(NUM_ACCOUNTS)
  ) u_rate (
      .clk(clk),
      .rst(rst),
      .slot(slot),
      .ledger(ledger),
      .session_limits(session_limits),
      .global_limits(global_limits),
      .verdict(verdict),
      .init_busy(init_busy)
  );

  // Limit tables by epoch
  pair_t session_table[MAX_EPOCHS][NUM_SESSIONS];
  pair_t account_table[MAX_EPOCHS];
  int epoch_now;
  int epoch_at[HISTORY];

  // Model state
  bucket_t session_message[NUM_SESSIONS];
  bucket_t session_order[NUM_SESSIONS];
  bucket_t account_message[NUM_ACCOUNTS];
  bucket_t account_order[NUM_ACCOUNTS];
  record_t history[HISTORY];
  bit accepted[HISTORY];
  longint last_slot[NUM_SESSIONS];

  // Traffic knobs, set by the test program
  string test_name;
  int percent_send;
  int percent_order;
  int percent_other_reject;
  int percent_gate_cancel;
  int percent_framing;
  int account_low;
  int account_high;
  int percent_bad_account;
  bit traffic_on;
  bit busy_ok;

  // Progress and results
  longint cycle;
  longint records;
  longint errors;
  longint checked;
  longint by_reason[38];
  longint recovered[38];
  bit waiting_recovery[38][NUM_ACCOUNTS+NUM_SESSIONS];
  longint wrap_records;
  longint first_cycle_records;
  longint idle_passes;
  bit idle_window;

  logic [LIMIT_ENTRY_W-1:0] session_pipe;
  logic [LIMIT_ENTRY_W-1:0] global_pipe;

  function automatic int min_spacing();
    return (NUM_SESSIONS >= 4) ? 4 : 6;
  endfunction

  function automatic longint tick_of(input longint at);
    return at >>> TICK_SHIFT;
  endfunction

  // Reference rules: refill or restart, then check
  function automatic void use_bucket(inout bucket_t bucket, input setting_t setting,
                                     input longint tick);
    longint full;
    full = longint'(setting.burst) * TOKEN;
    if (bucket.refill != setting.refill || bucket.burst != setting.burst) begin
      bucket.level = full;
    end else begin
      bucket.level = bucket.level + longint'(setting.refill) * (tick - bucket.last_tick);
      if (bucket.level > full) bucket.level = full;
    end
    bucket.last_tick = tick;
    bucket.refill = setting.refill;
    bucket.burst = setting.burst;
  endfunction

  function automatic bit has_token(input bucket_t bucket);
    return bucket.burst == 0 || bucket.level >= TOKEN;
  endfunction

  function automatic void take_token(inout bucket_t bucket);
    if (bucket.burst != 0) bucket.level = bucket.level - TOKEN;
  endfunction

  function automatic void reset_model();
    bucket_t empty;
    empty = '{level: 0, last_tick: 0, refill: 0, burst: 0};
    foreach (session_message[s]) begin
      session_message[s] = empty;
      session_order[s] = empty;
      last_slot[s] = -1000;
    end
    foreach (account_message[a]) begin
      account_message[a] = empty;
      account_order[a]   = empty;
    end
    foreach (history[h]) begin
      history[h]  = '{default: 0};
      accepted[h] = 1'b0;
    end
  endfunction

  function automatic logic [LIMIT_ENTRY_W-1:0] session_entry(input int epoch, input int index);
    session_limits_t entry;
    entry = '0;
    if (index < NUM_SESSIONS) begin
      entry.message_refill = 16'(session_table[epoch][index].message.refill);
      entry.message_burst = 16'(session_table[epoch][index].message.burst);
      entry.order_refill = 16'(session_table[epoch][index].order.refill);
      entry.order_burst = 16'(session_table[epoch][index].order.burst);
    end
    return entry;
  endfunction

  function automatic logic [LIMIT_ENTRY_W-1:0] global_entry(input int epoch);
    global_limits_t entry;
    entry = '0;
    entry.account_message_refill = 16'(account_table[epoch].message.refill);
    entry.account_message_burst = 16'(account_table[epoch].message.burst);
    entry.account_order_refill = 16'(account_table[epoch].order.refill);
    entry.account_order_burst = 16'(account_table[epoch].order.burst);
    return entry;
  endfunction

  // Commit: the next epoch takes the given settings
  task automatic commit(input pair_t sessions[NUM_SESSIONS], input pair_t accounts);
    if (epoch_now + 1 >= MAX_EPOCHS) begin
      $display("ERROR too many commits");
      errors++;
      return;
    end
    foreach (sessions[s]) session_table[epoch_now+1][s] = sessions[s];
    account_table[epoch_now+1] = accounts;
    epoch_now++;
  endtask

  function automatic setting_t random_setting(input bit allow_off);
    setting_t setting;
    setting.burst  = (allow_off && $urandom_range(0, 7) == 0) ? 0 : $urandom_range(1, 6);
    setting.refill = ($urandom_range(0, 9) == 0) ? 0 : $urandom_range(2000, 40000);
    return setting;
  endfunction

  task automatic commit_random(input bit allow_off);
    pair_t sessions [NUM_SESSIONS];
    pair_t accounts;
    foreach (sessions[s]) begin
      sessions[s].message = random_setting(allow_off);
      sessions[s].order   = random_setting(allow_off);
    end
    accounts.message = random_setting(allow_off);
    accounts.order   = random_setting(allow_off);
    commit(sessions, accounts);
  endtask

  task automatic commit_same();
    pair_t sessions[NUM_SESSIONS];
    foreach (sessions[s]) sessions[s] = session_table[epoch_now][s];
    commit(sessions, account_table[epoch_now]);
  endtask

  // Model one slot at the ledger stage and return the decision
  function automatic bit decide(input int index, input reason_e [COMBINATIONS-1:0] seen);
    record_t record;
    reason_e expected;
    int combination;
    pair_t session_setting;
    pair_t account_setting;
    longint tick;
    bit session_message_pass, account_message_pass, session_order_pass, account_order_pass;
    bit accept;

    record = history[index];
    combination = 2 * int'(accepted[(index+HISTORY-2)%HISTORY]) + int'(accepted[(index+HISTORY-1)%HISTORY]);
    expected = REASON_NONE;
    accept = 1'b0;

    if (record.present && record.touch) begin
      tick = tick_of(record.slot);
      session_setting = session_table[record.epoch][record.session];
      account_setting = account_table[record.epoch];

      use_bucket(session_message[record.session], session_setting.message, tick);
      use_bucket(session_order[record.session], session_setting.order, tick);
      session_message_pass = has_token(session_message[record.session]);
      session_order_pass   = has_token(session_order[record.session]);
      account_message_pass = 1'b1;
      account_order_pass   = 1'b1;
      if (record.use_account) begin
        use_bucket(account_message[record.account], account_setting.message, tick);
        use_bucket(account_order[record.account], account_setting.order, tick);
        account_message_pass = has_token(account_message[record.account]);
        account_order_pass   = has_token(account_order[record.account]);
      end

      if (!session_message_pass) expected = REASON_SESSION_MSG_RATE;
      else if (!account_message_pass) expected = REASON_ACCOUNT_MSG_RATE;
      else if (record.is_order && !session_order_pass) expected = REASON_SESSION_ORDER_RATE;
      else if (record.is_order && !account_order_pass) expected = REASON_ACCOUNT_ORDER_RATE;

      // Message tokens go whatever the decision
      if (session_message_pass) take_token(session_message[record.session]);
      if (record.use_account && account_message_pass) take_token(account_message[record.account]);

      accept = expected == REASON_NONE && !record.other_reject && record.use_account;
      if (accept && record.is_order) begin
        take_token(session_order[record.session]);
        take_token(account_order[record.account]);
      end

      by_reason[expected]++;
      if (expected != REASON_NONE) begin
        waiting_recovery[expected][key_of(expected, record)] = 1'b1;
      end else begin
        for (int reason = 8; reason <= 27; reason++) begin
          if (waiting_recovery[reason][key_of(reason_e'(reason), record)]) begin
            waiting_recovery[reason][key_of(reason_e'(reason), record)] = 1'b0;
            recovered[reason]++;
          end
        end
      end
      if (idle_window && record.account == 0 && expected == REASON_NONE) idle_passes++;
      if (tick_of(
              record.slot
          ) >= tick_of(
              WRAP_CYCLES
          ) - 4 && tick_of(
              record.slot
          ) <= tick_of(
              WRAP_CYCLES
          ) + 4)
        wrap_records++;
    end else if (record.present && !record.gate_cancel && !record.touch) begin
      accept = 1'b0;
    end else if (record.present && record.gate_cancel) begin
      accept = 1'b1;
    end

    if (seen[combination] !== expected) begin
      errors++;
      if (errors <= 20) begin
        $display(
            "ERROR slot %0d session %0d account %0d order %0d epoch %0d: rate reason %0d, model %0d",
            record.slot, record.session, record.account, record.is_order, record.epoch,
            seen[combination], expected);
      end
    end
    checked++;
    return accept;
  endfunction

  function automatic int key_of(input reason_e reason, input record_t record);
    if (reason == REASON_SESSION_MSG_RATE || reason == REASON_SESSION_ORDER_RATE
        || !record.use_account) begin
      return NUM_ACCOUNTS + record.session;
    end
    return record.account;
  endfunction

  // Make the record for the slot of the next cycle
  function automatic record_t make_record(input longint at);
    record_t record;
    int session;
    record = '{default: 0};
    session = int'(at % NUM_SESSIONS);
    record.session = session;
    record.slot = at;
    record.epoch = epoch_at[(at-longint'($urandom_range(1, NUM_SESSIONS)))%HISTORY];
    if (!traffic_on) return record;

    if ($urandom_range(0, 99) < percent_gate_cancel) begin
      record.present = 1'b1;
      record.gate_cancel = 1'b1;
      return record;
    end
    if (at - last_slot[session] < min_spacing() || $urandom_range(0, 99) >= percent_send) begin
      return record;
    end

    record.present = 1'b1;
    last_slot[session] = at;
    record.touch = $urandom_range(0, 99) >= percent_framing;
    record.is_order = $urandom_range(0, 99) < percent_order;
    record.account = $urandom_range(account_low, account_high);
    if ($urandom_range(0, 99) < percent_bad_account)
      record.account = NUM_ACCOUNTS + $urandom_range(0, 3);
    record.use_account  = record.account < NUM_ACCOUNTS;
    record.other_reject = $urandom_range(0, 99) < percent_other_reject;
    return record;
  endfunction

  // Drive one cycle ahead and check at the ledger stage
  always @(posedge clk) begin
    longint next_cycle;
    record_t record;
    reason_e [COMBINATIONS-1:0] seen;
    int ledger_index;
    bit accept;

    next_cycle = rst ? 0 : cycle + 1;
    seen = verdict.reason;

    // Limit tables answer two cycles after the read
    session_pipe <= session_limits.rd_en ? session_entry(
        int'(session_limits.rd_epoch), int'(session_limits.rd_index)
    ) : 'x;
    global_pipe <= global_limits.rd_en ? global_entry(int'(global_limits.rd_epoch)) : 'x;
    session_limits.rd_data <= session_pipe;
    global_limits.rd_data <= global_pipe;

    if (rst) begin
      reset_model();
      ledger.ord_accept <= 1'b0;
      slot.ord_valid <= 1'b0;
      for (int h = 0; h < HISTORY; h++) epoch_at[h] = epoch_now;
    end else begin
      // The slot at stage 9 this cycle reaches the ledger stage next cycle
      accept = 1'b0;
      if (cycle >= STAGE_VERDICT) begin
        ledger_index = int'((cycle - STAGE_VERDICT) % HISTORY);
        accept = decide(ledger_index, seen);
        accepted[ledger_index] = accept;
      end
      ledger.ord_accept <= accept;
      ledger.ord_valid  <= 1'b0;

      // Present the next slot
      epoch_at[next_cycle%HISTORY] = epoch_now;
      if (busy_ok || next_cycle >= NUM_ACCOUNTS) begin
        record = make_record(next_cycle);
      end else begin
        record = '{default: 0};
        record.slot = next_cycle;
      end
      history[next_cycle%HISTORY] = record;
      if (next_cycle == NUM_ACCOUNTS && record.present && record.touch) first_cycle_records++;
      accepted[next_cycle%HISTORY] = 1'b0;
      if (record.present) records++;

      slot.slot_valid <= record.present;
      slot.session <= SESSION_W'(next_cycle % NUM_SESSIONS);
      slot.ord_valid <= record.present;
      slot.ord_reason <= (record.present && !record.touch && !record.gate_cancel) ? REASON_SEQUENCE : REASON_NONE;
      slot.ord_epoch <= EPOCH_W'(record.epoch);
      slot.ord <= '0;
      slot.ord.msg_type <= record.gate_cancel ? TYPE_CANCEL : (record.is_order ? (($urandom_range(
          0, 1
      ) == 0) ? TYPE_NEW : TYPE_REPLACE) : TYPE_CANCEL);
      slot.ord.account <= ACCOUNT_FIELD_W'(record.account);
      slot.ord.flags <= record.gate_cancel ? FLAGS_W'(1 << FLAG_GATE_CANCEL) : '0;
      slot.exe_valid <= 1'b0;
      slot.rb_valid <= 1'b0;
    end
    cycle <= next_cycle;
  end

  task automatic run(input longint cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic pulse_reset();
    rst = 1'b1;
    repeat (3) @(posedge clk);
    rst = 1'b0;
  endtask

  task automatic report_progress();
    $display("cycle %0d: %0d records, %0d checked, %0d errors", cycle, records, checked, errors);
  endtask

  task automatic default_knobs();
    percent_send = 60;
    percent_order = 70;
    percent_other_reject = 15;
    percent_gate_cancel = 3;
    percent_framing = 3;
    account_low = 0;
    account_high = NUM_ACCOUNTS - 1;
    percent_bad_account = 3;
    traffic_on = 1'b1;
    busy_ok = 1'b0;
  endtask

  // Each bucket in turn: drain it, then let it refill
  task automatic test_reject_recover();
    pair_t sessions [NUM_SESSIONS];
    pair_t accounts;
    setting_t off, tight, loose;
    off   = '{refill: 0, burst: 0};
    tight = '{refill: 3000, burst: 3};
    loose = '{refill: 0, burst: 0};
    for (int bucket = 0; bucket < 4; bucket++) begin
      foreach (sessions[s]) sessions[s] = '{message: loose, order: loose};
      accounts = '{message: loose, order: loose};
      case (bucket)
        0: foreach (sessions[s]) sessions[s].message = tight;
        1: accounts.message = tight;
        2: foreach (sessions[s]) sessions[s].order = tight;
        default: accounts.order = tight;
      endcase
      commit(sessions, accounts);
      $display("bucket %0d: flood", bucket);
      percent_send = 100;
      traffic_on   = 1'b1;
      run(3000);
      $display("bucket %0d: idle", bucket);
      traffic_on = 1'b0;
      run(2000);
      traffic_on   = 1'b1;
      percent_send = 20;
      run(3000);
      report_progress();
    end
    foreach (sessions[s]) sessions[s] = '{message: off, order: off};
    commit(sessions, '{message: off, order: off});
    run(500);
  endtask

  // Orders of one account in consecutive slots from every session
  task automatic test_consecutive();
    pair_t sessions[NUM_SESSIONS];
    setting_t loose;
    loose = '{refill: 0, burst: 0};
    foreach (sessions[s]) sessions[s] = '{message: loose, order: loose};
    account_low = 0;
    account_high = 0;
    percent_bad_account = 0;
    percent_gate_cancel = 0;
    percent_framing = 0;
    percent_send = 100;
    for (int round = 0; round < 8; round++) begin
      setting_t edge_setting;
      edge_setting = '{refill: 20000 + 6000 * round, burst: 1 + round % 3};
      percent_other_reject = 10 * (round % 4);
      commit(sessions, '{message: (round % 2) ? edge_setting : loose, order: edge_setting});
      run(6000);
      report_progress();
    end
  endtask

  // Settings change under records in flight
  task automatic test_commit();
    percent_send = 90;
    account_high = 3;
    for (int round = 0; round < 400; round++) begin
      if ($urandom_range(0, 3) == 0) commit_same();
      else commit_random(1'b1);
      run($urandom_range(2, 60));
      if (round % 50 == 0) report_progress();
    end
  endtask

  // Refill that lands across the tick wrap
  task automatic test_wrap();
    commit_random(1'b0);
    account_high = 1;
    percent_send = 30;
    $display("running up to the wrap");
    traffic_on = 1'b0;
    run(WRAP_CYCLES - 3000 - int'(cycle));
    for (int round = 0; round < 12; round++) begin
      traffic_on = 1'b1;
      run(300);
      traffic_on = 1'b0;
      run(200);
      if (round == 6) commit_random(1'b0);
    end
    report_progress();
    if (wrap_records == 0) begin
      $display("ERROR no record met the wrap");
      errors++;
    end
  endtask

  // An account idle for more than a wrap comes back full
  task automatic test_idle();
    pair_t sessions[NUM_SESSIONS];
    setting_t off, tight;
    off   = '{refill: 0, burst: 0};
    tight = '{refill: 100, burst: 4};
    foreach (sessions[s]) sessions[s] = '{message: off, order: off};
    commit(sessions, '{message: tight, order: off});
    account_low = 0;
    account_high = 0;
    percent_bad_account = 0;
    percent_other_reject = 0;
    percent_send = 100;
    $display("draining account 0");
    run(400);
    traffic_on = 1'b0;
    $display("idle for more than a wrap");
    run(WRAP_CYCLES + 70000);
    idle_window = 1'b1;
    traffic_on  = 1'b1;
    run(200);
    traffic_on = 1'b0;
    run(20);
    idle_window = 1'b0;
    report_progress();
    if (idle_passes != 4) begin
      $display("ERROR account 0 passed %0d records after the idle time, burst is 4", idle_passes);
      errors++;
    end
  endtask

  // Reset in mid-traffic, with a record in the first cycle after the sweep
  task automatic test_reset();
    first_cycle_records = 0;
    for (int round = 0; round < 4; round++) begin
      commit_random(1'b0);
      run($urandom_range(300, 3000));
      $display("reset %0d at cycle %0d", round, cycle);
      pulse_reset();
      percent_send = 100;
      percent_gate_cancel = 0;
      percent_framing = 0;
      run(NUM_ACCOUNTS + 40);
      default_knobs();
      report_progress();
    end
    if (first_cycle_records != 4) begin
      $display("ERROR only %0d of 4 resets met a record in the first cycle after the sweep",
               first_cycle_records);
      errors++;
    end
  endtask

  task automatic test_random();
    for (int round = 0; round < 40; round++) begin
      if ($urandom_range(0, 2) == 0) commit_same();
      else commit_random(1'b1);
      account_high = $urandom_range(0, 1) ? NUM_ACCOUNTS - 1 : 2;
      percent_send = $urandom_range(20, 100);
      run($urandom_range(200, 2500));
      if (round % 10 == 0) report_progress();
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "rate_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("Running %s with %0d sessions and %0d accounts", test_name, NUM_SESSIONS,
             NUM_ACCOUNTS);

    epoch_now = 0;
    foreach (session_table[e, s]) session_table[e][s] = '{message: '{0, 0}, order: '{0, 0}};
    foreach (account_table[e]) account_table[e] = '{message: '{0, 0}, order: '{0, 0}};
    default_knobs();
    idle_window = 1'b0;
    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst = 1'b0;
    run(NUM_ACCOUNTS + 20);

    case (test_name)
      "rate_reject_recover", "rate_reject_recover_small": test_reject_recover();
      "rate_consecutive": test_consecutive();
      "rate_commit", "rate_commit_small": test_commit();
      "rate_wrap", "rate_wrap_small": test_wrap();
      "rate_idle", "rate_idle_small": test_idle();
      "rate_reset", "rate_reset_small": test_reset();
      "rate_random", "rate_random_small": test_random();
      default: begin
        $display("ERROR unknown test %s", test_name);
        errors++;
      end
    endcase

    traffic_on = 1'b0;
    run(40);
    report_progress();
    for (int reason = 8; reason <= 27; reason++) begin
      if (by_reason[reason] != 0) begin
        $display("  reason %0d: %0d rejects, %0d recoveries", reason, by_reason[reason],
                 recovered[reason]);
      end
    end
    $display("  passes: %0d", by_reason[0]);

    if (test_name == "rate_reject_recover" || test_name == "rate_reject_recover_small") begin
      foreach (recovered[reason]) begin
        if ((reason == 8 || reason == 9 || reason == 26 || reason == 27) && recovered[reason] == 0) begin
          $display("ERROR reason %0d never rejected and recovered", reason);
          errors++;
        end
      end
    end
    if (checked == 0 || by_reason[0] == 0) begin
      $display("ERROR nothing was checked");
      errors++;
    end

    if (errors != 0) begin
      $display("ERROR %s failed with %0d errors", test_name, errors);
    end else begin
      $display("TEST PASSED %s", test_name);
    end
    $finish;
  end

endmodule
