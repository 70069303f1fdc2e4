// Readbacks beside records in flight

// Readbacks written while every active session holds the last beat of an order, of an execution
// report, of both or of an order record 12 beats long back. The framers have taken five beats of those records, so the slots that
// the readbacks take can be ones for which a record was expected. Each readback must return its
// own row as it stands after every earlier slot. With +instr_find an instrument find takes the
// place of each readback and must find the read instrument at its index. The held records name other accounts, except
// that orders held beside a positions readback alternate with other pairs of the read account.
class szp_test_readback_late_beat extends szp_test_timed;
  localparam int ACCOUNT = 3;
  localparam int INSTRUMENT = 2;
  localparam int OTHER_INSTRUMENT = 5;
  localparam longint PRICE = 1000;

  int hold;
  int table_select;
  bit hold_orders;
  bit hold_reports;
  bit hold_long;
  bit instr_find;
  longint longest_find;
  int readbacks;
  int wrong;
  szp_txn read_order;
  szp_txn resting[MAX_SESSIONS];

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  function string compare_positions(bit hit, logic [LIMIT_ENTRY_W-1:0] data);
    u64_t key = szp_gate_model::entry_key(ACCOUNT, env.instrument_id(INSTRUMENT));
    szp_model_entry entry = env.model.entries.exists(key) ? env.model.entries[key] : null;
    if (entry == null) return "the model holds no entry for the pair";
    if (hit && wide_t'($signed(data[63:0])) == entry.position &&
        wide_t'(data[127:64]) == entry.open_buy_qty && wide_t'(data[191:128]) == entry.open_sell_qty &&
        wide_t'($signed(data[383:256])) == entry.net) begin
      return "";
    end
    return $sformatf("pair %0d/%0d reads hit %0d P %0d OB %0d OS %0d net %0d, the model holds P %0d OB %0d OS %0d net %0d",
                     ACCOUNT, INSTRUMENT, hit, $signed(data[63:0]), data[127:64], data[191:128],
                     $signed(data[383:256]), entry.position, entry.open_buy_qty,
                     entry.open_sell_qty, entry.net);
  endfunction

  function string compare_account(bit hit, logic [LIMIT_ENTRY_W-1:0] data);
    szp_model_account row = env.model.accounts.exists(ACCOUNT) ? env.model.accounts[ACCOUNT] : null;
    if (row == null) return "the model holds no row for the account";
    if (hit && wide_t'(data[127:0]) == row.open_buy && wide_t'(data[255:128]) == row.open_sell &&
        wide_t'(data[383:256]) == row.net && wide_t'(data[511:384]) == row.gross) begin
      return "";
    end
    return $sformatf("account %0d reads hit %0d AB %0d AS %0d NET %0d G %0d, the model holds %0d %0d %0d %0d",
                     ACCOUNT, hit, data[127:0], data[255:128], $signed(data[383:256]),
                     data[511:384], row.open_buy, row.open_sell, row.net, row.gross);
  endfunction

  function string compare_order(bit hit, logic [LIMIT_ENTRY_W-1:0] data);
    order_rec_t out = read_order.out_image;
    szp_model_order order;
    logic [4:0] flags;
    if (!env.model.orders.exists(int'(out.handle))) return "the model holds no order for the handle";
    order = env.model.orders[int'(out.handle)];
    flags = {order.cancel_pending && order.live, order.replace_pending && order.live, order.sell,
             order.live, 1'b1};
    if (data[4:0] == flags && data[15:8] == 8'(order.generation) &&
        data[39:24] == 16'(order.account) && data[71:40] == order.instrument[31:0] &&
        data[135:72] == order.coid && data[359:328] == 32'(order.filled) &&
        wide_t'(data[455:360]) == szp_gate_model::reserved_notional(order) &&
        wide_t'(data[487:456]) == szp_gate_model::reserved_quantity(order)) begin
      return "";
    end
    return $sformatf("handle %0d reads flags %02h generation %0d account %0d filled %0d R %0d Q %0d, the model holds %02h %0d %0d %0d %0d %0d",
                     out.handle, data[4:0], data[15:8], data[39:24], data[359:328], data[455:360],
                     data[487:456], flags, order.generation, order.account, order.filled,
                     szp_gate_model::reserved_notional(order),
                     szp_gate_model::reserved_quantity(order));
  endfunction

  function string compare_counters(bit hit, logic [LIMIT_ENTRY_W-1:0] data);
    bit counted = env.board.account_counts.exists(ACCOUNT);
    string text = "";
    for (int word = 0; word < szp_tb_scoreboard::COUNTER_WORDS; word++) begin
      int unsigned want = counted ? env.board.account_counts[ACCOUNT][word] : 0;
      if (data[32*word+:32] != want) text = {text, $sformatf(" word %0d %0d (model %0d)", word,
                                                          data[32*word+:32], want)};
    end
    if (hit && text == "") return "";
    return $sformatf("counters of account %0d read hit %0d:%s", ACCOUNT, hit, text);
  endfunction

  // Start the readback, wait for it and compare the row with the model
  task expect_row(string what);
    logic [31:0] status;
    logic [31:0] word_value;
    logic [LIMIT_ENTRY_W-1:0] data = '0;
    longint data_cycle;
    string problem;
    env.axil.write(REG_READ_CMD, 32'd1, data_cycle);
    do env.read(REG_READ_STATUS, status); while (status[0]);
    for (int word = 0; word < 16; word++) begin
      env.read(REG_READ_DATA + 16'(4 * word), word_value);
      data[32*word+:32] = word_value;
    end
    readbacks++;
    case (table_select)
      0: problem = compare_account(status[1], data);
      2: problem = compare_order(status[1], data);
      3: problem = compare_counters(status[1], data);
      default: problem = compare_positions(status[1], data);
    endcase
    if (problem != "") begin
      wrong++;
      szp_tb_log::error($sformatf("%s (READ_CMD at cycle %0d): %s", what, data_cycle, problem));
    end
  endtask

  // Find the read instrument and check its index
  task expect_find(string what);
    logic [31:0] status;
    longint data_cycle;
    env.axil.write(REG_INSTR_CMD, 32'd3, data_cycle);
    do env.read(REG_INSTR_STATUS, status); while (status[szp_tb_env::INSTR_BUSY]);
    readbacks++;
    if (env.cycle - data_cycle > longest_find) longest_find = env.cycle - data_cycle;
    if (int'(status[6:4]) != szp_tb_env::INSTR_OK || int'(status[31:16]) != INSTRUMENT) begin
      wrong++;
      szp_tb_log::error($sformatf("%s (INSTR_CMD at cycle %0d): find result %0d index %0d",
                                  what, data_cycle, status[6:4], status[31:16]));
    end
  endtask

  // Records of other accounts or pairs on every active session, each with its last beat held
  // back, and a readback written the given number of cycles into the hold
  task trial(int delay);
    order_rec_t recs[MAX_SESSIONS];
    szp_txn txns[MAX_SESSIONS];
    longint done = env.cycle + 40 + hold;
    for (int session = 0; session < env.active_sessions; session++) begin
      szp_tb_packet packet;
      u64_t coid;
      bit same_account = table_select == 1 && (delay + session) % 2 == 0;
      if (hold_orders) begin
        recs[session] = env.clients[session].new_order(
            same_account ? ACCOUNT : ACCOUNT + 1 + session, env.instrument_id(OTHER_INSTRUMENT),
            session % 2, 1, PRICE, coid);

        // Give a record that fails framing a sequence number of its own
        if (hold_long) begin
          env.clients[session].next_seq--;
          recs[session].seq_num = recs[session].seq_num + 1000;
        end
        env.decided[session].delete(recs[session].seq_num);
        packet = szp_tb_packet::from_image(recs[session], hold_long ? 12 : RECORD_BEATS);
        packet.done_cycle_target = done;
        packet.last_hold = hold;
        env.order_drivers[session].send(packet);
      end
      if (hold_reports && resting[session] != null) begin
        packet = szp_tb_packet::from_image(env.report_for(session, EXEC_ACK, resting[session]));
        packet.done_cycle_target = done;
        packet.last_hold = hold;
        env.exec_drivers[session].send(packet);
      end
    end
    env.wait_until(done - hold + delay);
    if (instr_find) begin
      expect_find($sformatf("find written %0d cycles into a hold of the last beats due at cycle %0d",
                            delay, done));
    end else begin
      expect_row($sformatf("readback written %0d cycles into a hold of the last beats due at cycle %0d",
                           delay, done));
    end
    if (!hold_orders) begin
      env.wait_quiet(4);
      return;
    end
    for (int session = 0; session < env.active_sessions; session++) begin
      decision_of(session, recs[session], hold_long ? REASON_MALFORMED_LENGTH : REASON_NONE,
                  $sformatf("order held %0d cycles before its last beat, session %0d", hold,
                            session), txns[session]);
    end
    env.wait_quiet(4);
    for (int session = 0; session < env.active_sessions; session++) begin
      if (txns[session] != null && !txns[session].on_reject_port) begin
        report(session, EXEC_CANCELLED, txns[session]);
      end
    end
  endtask

  task run();
    order_rec_t read_image;
    string held = "order";
    string names[4] = '{"account ledger", "positions", "order state", "counters"};
    hold = 48;
    table_select = 1;
    void'($value$plusargs("hold=%d", hold));
    void'($value$plusargs("held=%s", held));
    void'($value$plusargs("read_table=%d", table_select));
    instr_find = $test$plusargs("instr_find");
    hold_long = held == "long";
    hold_orders = held inside {"order", "both", "long"};
    hold_reports = held inside {"report", "both"};
    venue_off();
    bring_up(8, 8);

    step("rows to read: an order of 10 with 4 filled");
    new_order(0, ACCOUNT, env.instrument_id(INSTRUMENT), 0, 10, PRICE, REASON_NONE,
              "order of the read pair", read_order);
    if (read_order == null) return;
    report(0, EXEC_PARTIAL_FILL, read_order, 4, PRICE);

    // Resting orders of other accounts that the held reports acknowledge
    if (hold_reports) begin
      for (int session = 0; session < env.active_sessions; session++) begin
        new_order(session, ACCOUNT + 1 + session, env.instrument_id(OTHER_INSTRUMENT + 1), 0, 5,
                  PRICE, REASON_NONE, "resting order of another account", resting[session]);
      end
    end
    env.write(REG_READ_TABLE, 32'(table_select));
    read_image = read_order.out_image;
    env.write(REG_READ_INDEX, table_select == 2 ? 32'(read_image.handle) : 32'(ACCOUNT));
    env.write(REG_READ_KEY, 32'(env.instrument_id(INSTRUMENT)));
    env.write(REG_INSTR_ID, 32'(env.instrument_id(INSTRUMENT)));
    if (instr_find) expect_find("find with no record in flight");
    else expect_row("readback with no record in flight");

    step($sformatf("%s readbacks 0 to %0d cycles into a hold of %0d cycles before the last beats of each %s",
                   names[table_select % 4], hold - 16, hold, held));
    for (int delay = 0; delay <= hold - 16; delay += 2) trial(delay);
    if (instr_find) begin
      step($sformatf("%0d finds, %0d wrong, the longest %0d cycles from its INSTR_CMD write",
                     readbacks, wrong, longest_find));
    end else begin
      step($sformatf("%0d readbacks, %0d wrong", readbacks, wrong));
    end
    report(0, EXEC_CANCELLED, read_order);
    for (int session = 0; session < env.active_sessions; session++) begin
      if (resting[session] != null) report(session, EXEC_CANCELLED, resting[session]);
    end
    env.finish_checks();
  endtask
endclass
