// Register commands beside held last beats

// Every active session sends beats 0 to 4 of an order, and with +held=both of an execution
// report, back to back and then holds the last beat back. Starting 40 cycles after beat 4, a
// readback of every table and every instrument command is written one after another (only the
// positions readback with +commands=positions). Each must end within the bound however long the
// client holds the beat, and must return its row or result as it stands after every earlier slot.
// The held records then complete in the cycle they are presented and are decided 20 cycles later.
class szp_test_held_commands extends szp_test_readback_late_beat;
  localparam int NEW_INDEX = 9;
  localparam logic [31:0] NEW_ID = 32'h0C0F_FEE0;

  longint durations[string];

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // Note how long the last command of a kind took, from the polls of its status
  task note_duration(string what, int kind);
    szp_tb_command command = env.commands.active[kind];
    if (command == null || !command.ended()) begin
      szp_tb_log::error($sformatf("%s: the command monitor saw no end", what));
      return;
    end
    durations[what] = command.first_clear - command.written;
    step($sformatf("%s ended %0d to %0d cycles after its write", what,
                   command.last_busy + 1 - command.written, command.first_clear - command.written));
  endtask

  // One readback with command 1, or 2 to read and clear the counters
  task readback(int table_index, int index, int command, string what);
    logic [31:0] status;
    logic [31:0] word_value;
    logic [LIMIT_ENTRY_W-1:0] data = '0;
    longint data_cycle;
    string problem;
    table_select = table_index;
    env.write(REG_READ_TABLE, 32'(table_index));
    env.write(REG_READ_INDEX, 32'(index));
    env.write(REG_READ_KEY, 32'(env.instrument_id(INSTRUMENT)));
    env.axil.write(REG_READ_CMD, 32'(command), data_cycle);
    do env.read(REG_READ_STATUS, status); while (status[0]);
    note_duration(what, szp_tb_command_monitor::READBACK);
    for (int word = 0; word < 16; word++) begin
      env.read(REG_READ_DATA + 16'(4 * word), word_value);
      data[32*word+:32] = word_value;
    end
    readbacks++;
    case (table_index)
      0: problem = compare_account(status[1], data);
      2: problem = compare_order(status[1], data);
      3: problem = compare_counters(status[1], data);
      default: problem = compare_positions(status[1], data);
    endcase
    if (problem != "") begin
      wrong++;
      szp_tb_log::error($sformatf("%s (READ_CMD at cycle %0d): %s", what, data_cycle, problem));
    end
    if (command == szp_tb_env::CLEAR_COUNTERS && env.board.account_counts.exists(ACCOUNT))
      env.board.account_counts.delete(ACCOUNT);
  endtask

  task instrument_commands();
    int result;
    env.write(REG_INSTR_ID, 32'(env.instrument_id(INSTRUMENT)));
    expect_find("instrument find");
    note_duration("instrument find", szp_tb_command_monitor::INSTRUMENT);
    env.insert_instrument(u64_t'(NEW_ID), NEW_INDEX);
    note_duration("instrument insert", szp_tb_command_monitor::INSTRUMENT);
    env.delete_instrument(u64_t'(NEW_ID));
    note_duration("instrument delete", szp_tb_command_monitor::INSTRUMENT);
    env.instrument_command(3, u64_t'(NEW_ID), 0, result);
    if (result != szp_tb_env::INSTR_NOT_FOUND)
      szp_tb_log::error($sformatf("find after the delete: result %0d", result));
  endtask

  task run();
    order_rec_t recs[MAX_SESSIONS];
    szp_txn txns[MAX_SESSIONS];
    string held = "both";
    string commands = "all";
    string records;
    order_rec_t read_image;
    longint done;
    longint longest = 0;
    hold = 3000;
    void'($value$plusargs("hold=%d", hold));
    void'($value$plusargs("held=%s", held));
    void'($value$plusargs("commands=%s", commands));
    hold_orders = 1;
    hold_reports = held == "both";
    venue_off();
    bring_up(8, 8);

    step("rows to read: an order of 10 with 4 filled");
    new_order(0, ACCOUNT, env.instrument_id(INSTRUMENT), 0, 10, PRICE, REASON_NONE,
              "order of the read pair", read_order);
    if (read_order == null) return;
    report(0, EXEC_PARTIAL_FILL, read_order, 4, PRICE);
    read_image = read_order.out_image;
    if (hold_reports) begin
      for (int session = 0; session < env.active_sessions; session++) begin
        new_order(session, ACCOUNT + 1 + session, env.instrument_id(OTHER_INSTRUMENT + 1), 0, 5,
                  PRICE, REASON_NONE, "resting order of another account", resting[session]);
      end
    end

    // Beat 4 is accepted in the cycle before the hold starts, and the last beat at done
    records = "order";
    if (hold_reports) records = "order and a report";
    step($sformatf("beats 0 to 4 of an %s on %0d sessions, the last beats held %0d cycles", records,
                   env.active_sessions, hold));
    done = env.cycle + 40 + hold;
    for (int session = 0; session < env.active_sessions; session++) begin
      szp_tb_packet packet;
      u64_t coid;
      recs[session] = env.clients[session].new_order(
          ACCOUNT + 1 + session, env.instrument_id(OTHER_INSTRUMENT), session % 2, 1, PRICE, coid);
      env.decided[session].delete(recs[session].seq_num);
      packet = szp_tb_packet::from_image(recs[session]);
      packet.done_cycle_target = done;
      packet.last_hold = hold;
      env.order_drivers[session].send(packet);
      if (hold_reports) begin
        packet = szp_tb_packet::from_image(env.report_for(session, EXEC_ACK, resting[session]));
        packet.done_cycle_target = done;
        packet.last_hold = hold;
        env.exec_drivers[session].send(packet);
      end
    end
    env.wait_until(done - hold - 1 + 40);

    step("commands while the last beats are held");
    if (commands == "positions") begin
      readback(1, ACCOUNT, 1, "positions readback");
    end else begin
      readback(0, ACCOUNT, 1, "account ledger readback");
      readback(1, ACCOUNT, 1, "positions readback");
      readback(2, int'(read_image.handle), 1, "order state readback");
      readback(3, ACCOUNT, 1, "counters readback");
      readback(3, ACCOUNT, szp_tb_env::CLEAR_COUNTERS, "counters read and clear");
      instrument_commands();
    end
    foreach (durations[what]) if (durations[what] > longest) longest = durations[what];
    step($sformatf("%0d commands, %0d wrong, the longest seen clear %0d cycles after its write",
                   durations.size(), wrong, longest));
    expect_reached(env.cycle < done, "every command ended before the held beats were due");

    // Held records complete when presented and keep their latency
    env.wait_until(done);
    for (int session = 0; session < env.active_sessions; session++) begin
      decision_of(session, recs[session], REASON_NONE,
                  $sformatf("order held %0d cycles before its last beat, session %0d", hold,
                            session), txns[session]);
      if (txns[session] != null && txns[session].done_cycle != done) begin
        szp_tb_log::error($sformatf("session %0d: held order completed at cycle %0d, presented at %0d",
                                    session, txns[session].done_cycle, done));
      end
    end
    env.wait_quiet(4);
    if (hold_reports) begin
      for (int session = 0; session < env.active_sessions; session++) begin
        if (env.last_report[session] == null || env.last_report[session].done_cycle != done) begin
          szp_tb_log::error($sformatf("session %0d: held report completed at cycle %0d, presented at %0d",
                                      session, env.last_report[session] == null ? -1 :
                                      env.last_report[session].done_cycle, done));
        end
      end
    end

    step("orders cancelled by the venue");
    for (int session = 0; session < env.active_sessions; session++) begin
      if (txns[session] != null && !txns[session].on_reject_port)
        report(session, EXEC_CANCELLED, txns[session]);
      if (resting[session] != null) report(session, EXEC_CANCELLED, resting[session]);
    end
    report(0, EXEC_CANCELLED, read_order);
    env.finish_checks();
  endtask
endclass

// Full-rate traffic on every session with readbacks and instrument finds written throughout. A
// command never waits 32 cycles under such traffic, so no beat may be held. Every read row but a
// pair's must hit, and every find must find its instrument.
class szp_test_readback_throughput extends szp_test_throughput;
  int commands_run;
  int misses;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task command_loop();
    bit hit;
    logic [LIMIT_ENTRY_W-1:0] data;
    wait (counting);
    while (!traffic_done) begin
      int account = int'($urandom_range(accounts - 1));
      int index = int'($urandom_range(instruments - 1));
      int pick = int'($urandom_range(4));
      case (pick)
        0: env.read_row(0, account, 0, 1, hit, data);
        1: env.read_row(1, account, env.instrument_id(index), 1, hit, data);
        2: env.read_row(2, int'($urandom_range(env.num_handles - 1)), 0, 1, hit, data);
        3: env.read_counters(account, szp_tb_env::READ_COUNTERS, hit, data);
        default: begin
          logic [31:0] status;
          env.write(REG_INSTR_ID, 32'(env.instrument_id(index)));
          env.write(REG_INSTR_CMD, 32'd3);
          do env.read(REG_INSTR_STATUS, status); while (status[szp_tb_env::INSTR_BUSY]);
          hit = int'(status[6:4]) == szp_tb_env::INSTR_OK && int'(status[31:16]) == index;
        end
      endcase
      if (!hit && pick != 1) begin
        misses++;
        szp_tb_log::error($sformatf("%s of account %0d, instrument index %0d missed",
                                    pick == 4 ? "find" : "readback", account, index));
      end
      commands_run++;
      env.wait_cycles(int'($urandom_range(16)));
    end
  endtask

  task run();
    fork
      command_loop();
    join_none
    super.run();
    step($sformatf("%0d readbacks and instrument finds beside the traffic, %0d missed",
                   commands_run, misses));
    expect_reached(commands_run > 0, "commands written during the traffic");
  endtask
endclass
