// Reads a cycle ahead

// A window in which an instrument command may land
class szp_test_window;
  longint from_cycle;
  longint to_cycle;
endclass

// Records placed next to the record whose ledger stage frees or takes the row they read: a COID
// ended by a report and sent again, a fill that ends an order or frees its account-instrument
// entry beside a new order on the pair, and instrument commands while orders name the instrument
// and its row neighbours. The keys of each table share one way-0 row. Ledgers are then read back
// while orders arrive with late beats, pairs only with +readbacks.
class szp_test_read_ahead extends szp_test_timed;
  localparam int GROUP = 6;
  localparam int NEIGHBOURS = 7;
  localparam longint QUANTITY = 10;
  localparam longint PRICE = 1000;
  localparam longint REUSE_LEAD = 64;
  localparam int NEIGHBOUR_INDEX = 16;
  localparam int CHURN_INDEX = 24;
  localparam int PAIR_INDEX = 32;
  localparam u64_t COID_BASE = u64_t'(3) << 48;
  localparam u64_t COID_VALUE = u64_t'(5) << 48;
  localparam u64_t STRAY_COID = u64_t'(7) << 56;
  localparam u64_t PAIR_BASE = 64'h6000_0000;
  localparam u64_t INSTRUMENT_BASE = 64'h7000_0000;

  // Cases reached, and those the test must reach
  int cases[string];
  string required[$];

  // Keys that share a way-0 row in their table
  u64_t coid_group[MAX_SESSIONS][$];
  int pair_accounts[$];
  u64_t pair_instruments[$];
  u64_t neighbours[$];
  u64_t churned;

  // Reports as they complete, by session and sequence number
  szp_txn reports[MAX_SESSIONS][u64_t];
  bit collecting;
  int strays;

  // Readbacks against orders with late beats
  bit readback_done;
  longint late_beats[$];

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  function void hit(string name);
    if (!cases.exists(name)) cases[name] = 0;
    cases[name]++;
  endfunction

  function void require(string name);
    required.push_back(name);
  endfunction

  static function bit accepted(szp_txn txn);
    return txn != null && !txn.on_reject_port;
  endfunction

  static function int reason_of(szp_txn txn);
    order_rec_t out;
    if (txn == null) return -1;
    out = txn.out_image;
    return txn.on_reject_port ? int'(out.reason) : int'(REASON_NONE);
  endfunction

  // Slots and record spacing
  function longint slot_ahead(int session, longint lead = 40);
    longint slot = env.cycle + lead;
    while (slot % env.num_sessions != session) slot++;
    return slot;
  endfunction

  function int session_of(longint slot);
    return int'(slot % env.num_sessions);
  endfunction

  function longint record_gap();
    longint gap = SPACING;
    while (gap % env.num_sessions != 0) gap++;
    return gap;
  endfunction

  // Keep every report that completes, so that its slot can be read back
  task collect_reports();
    szp_txn seen[MAX_SESSIONS];
    while (collecting) begin
      for (int session = 0; session < env.num_sessions; session++) begin
        szp_txn txn = env.last_report[session];
        if (txn != null && txn != seen[session]) begin
          exec_rec_t rec = txn.exec();
          seen[session] = txn;
          reports[session][u64_t'(rec.seq_num)] = txn;
        end
      end
      env.wait_cycles(1);
    end
  endtask

  task wait_report(int session, u64_t seq, output szp_txn txn);
    longint start = env.cycle;
    txn = null;
    while (!reports[session].exists(seq) || !reports[session][seq].processed) begin
      env.wait_cycles(1);
      if (env.cycle - start > 2000) begin
        szp_tb_log::error($sformatf("no report of session %0d sequence %0d applied", session, seq));
        return;
      end
    end
    txn = reports[session][seq];
  endtask

  // Send a report for a forwarded order so that it takes the given slot
  function u64_t report_at(logic [7:0] msg_type, szp_txn forwarded, longint slot,
                           longint quantity = 0);
    order_rec_t out = forwarded.out_image;
    int session = int'(out.session);
    exec_rec_t rec = env.report_for(session, msg_type, forwarded, quantity,
                                    quantity != 0 ? PRICE : 0);
    env.send_report(session, rec, 0, slot - 1);
    return u64_t'(rec.seq_num);
  endfunction

  // End an order at the venue
  function void end_order(szp_model_order order);
    env.send_report(order.session, szp_tb_records::report(
                    EXEC_CANCELLED, order.session, env.venues[order.session].next_seq++,
                    order.coid, order.account, order.instrument, int'(order.sell), order.handle,
                    order.generation, 0, 0));
  endfunction

  task end_every_order();
    szp_model_order live[$];
    foreach (env.model.orders[handle]) begin
      if (env.model.orders[handle].live) live.push_back(env.model.orders[handle]);
    end
    foreach (live[k]) end_order(live[k]);
    env.wait_quiet(8);
  endtask

  // End the pair's orders and bring its position back to zero with an unattributed fill
  task flatten(int account, u64_t instrument);
    u64_t key = szp_gate_model::entry_key(account, instrument);
    wide_t position;
    foreach (env.model.orders[handle]) begin
      szp_model_order order = env.model.orders[handle];
      if (order.live && order.account == account && order.instrument == instrument)
        end_order(order);
    end
    env.wait_quiet(8);
    if (!env.model.entries.exists(key)) return;
    position = env.model.entries[key].position;
    if (position == 0) return;
    send_exec(0, szp_tb_records::report(EXEC_FILL, 0, env.venues[0].next_seq++,
                                        STRAY_COID + u64_t'(strays++), account, instrument,
                                        position > 0 ? int'(SIDE_SELL) : int'(SIDE_BUY), 0, 0,
                                        longint'(position > 0 ? position : -position), PRICE));
  endtask

  // Find keys that share a way-0 row in each table
  task find_keys();
    int coid_rows = env.num_handles / 4;
    int instrument_rows = env.num_instruments / 4;
    int target;
    longint tried = 0;

    // COIDs of every session in one row
    target = szp_model_hash::row(szp_model_hash::coid_key(0, COID_BASE), 0, coid_rows);
    for (int session = 0; session < env.num_sessions; session++) begin
      for (u64_t coid = COID_BASE; coid_group[session].size() < GROUP; coid++) begin
        tried++;
        if (szp_model_hash::row(szp_model_hash::coid_key(session, coid), 0, coid_rows) == target)
          coid_group[session].push_back(coid);
      end
    end
    step($sformatf("%0d COIDs of each session in way 0 row %0d of the COID table, %0d hashed",
                   GROUP, target, tried));

    // Account-instrument pairs in one row, each on an instrument of its own
    tried = 0;
    target = szp_model_hash::row(szp_model_hash::pair_key(1, PAIR_BASE), 0, coid_rows);
    for (u64_t id = PAIR_BASE; pair_instruments.size() < GROUP; id++) begin
      for (int account = 1; account <= 4; account++) begin
        logic [95:0] key = szp_model_hash::pair_key(account, id);
        tried++;
        if (szp_model_hash::row(key, 0, coid_rows) == target) begin
          pair_accounts.push_back(account);
          pair_instruments.push_back(id);
          break;
        end
      end
    end
    step($sformatf("%0d pairs in way 0 row %0d of the positions table, %0d hashed", GROUP, target,
                   tried));

    // Instruments in one row, the last of them inserted and deleted while orders flow
    tried = 0;
    target = szp_model_hash::row(96'(INSTRUMENT_BASE), 0, instrument_rows);
    for (u64_t id = INSTRUMENT_BASE; neighbours.size() <= NEIGHBOURS; id++) begin
      tried++;
      if (szp_model_hash::row(96'(id), 0, instrument_rows) == target) neighbours.push_back(id);
    end
    churned = neighbours.pop_back();
    step($sformatf("%0d instruments in way 0 row %0d of the instrument table, %0d hashed",
                   NEIGHBOURS + 1, target, tried));
  endtask

  task set_up();
    szp_instrument_entry limited;
    venue_off();
    bring_up(8, 8);
    find_keys();

    // Pairs whose position limits tell an order before a fill from one after it
    limited = env.open_instrument();
    limited.max_long = 64'(QUANTITY);
    limited.max_short = 64'(QUANTITY - 1);
    foreach (neighbours[k]) env.stage_instrument(NEIGHBOUR_INDEX + k, env.open_instrument());
    env.stage_instrument(CHURN_INDEX, env.open_instrument());
    foreach (pair_instruments[k]) env.stage_instrument(PAIR_INDEX + k, limited);
    env.commit_and_settle();
    foreach (neighbours[k]) env.insert_instrument(neighbours[k], NEIGHBOUR_INDEX + k);
    foreach (pair_instruments[k]) env.insert_instrument(pair_instruments[k], PAIR_INDEX + k);
  endtask

  // A new order, a cancel or another new order, the COID sent again and a cancel of it, on
  // every session in adjacent slots. The report that ends the first order takes a slot from a
  // session's slot after the reuse to 16 slots ahead of it.
  task coid_rounds();
    int sessions = env.num_sessions;
    longint gap = record_gap();
    int offsets[$];
    int rounds;
    string kinds[3] = '{"a venue cancel", "a fill", "a venue reject"};
    for (int offset = -sessions; offset <= 16; offset += sessions) offsets.push_back(offset);
    offsets.shuffle();
    rounds = 6 * offsets.size();
    step($sformatf("%0d rounds of COID reuse on %0d sessions", rounds, sessions));
    for (int round = 0; round < rounds; round++) begin
      bit same_value = sessions > 1 && round % 2 == 0;
      int kind = round % 3;
      longint base = slot_ahead(0, 40);
      order_rec_t first[MAX_SESSIONS];
      order_rec_t middle[MAX_SESSIONS];
      order_rec_t reuse[MAX_SESSIONS];
      order_rec_t closing[MAX_SESSIONS];
      szp_txn first_txn[MAX_SESSIONS];
      szp_txn middle_txn[MAX_SESSIONS];
      szp_txn reuse_txn[MAX_SESSIONS];
      szp_txn closing_txn[MAX_SESSIONS];
      szp_txn report_txn[MAX_SESSIONS];
      u64_t report_seq[MAX_SESSIONS];
      int side = int'($urandom_range(1));
      longint closing_gap = gap + longint'(sessions > 1 ? 4 * ((round / 3) % 2) : (round / 3) % 5);

      // Queue the order records of every session
      for (int session = 0; session < sessions; session++) begin
        u64_t coid = same_value ? COID_VALUE + u64_t'(round) : coid_group[session][round % GROUP];
        u64_t other = same_value ? coid + 64'h1000 : coid_group[session][(round + 1) % GROUP];
        int account = 1 + session;
        u64_t instrument = env.instrument_id(session);
        first[session] = env.clients[session].make(TYPE_NEW, coid, account, instrument, side,
                                                   QUANTITY, PRICE);
        if (kind == 1) begin
          middle[session] = env.clients[session].make(TYPE_NEW, other, account, instrument, side,
                                                      QUANTITY, PRICE);
        end else begin
          middle[session] = env.clients[session].make(TYPE_CANCEL, coid, account, instrument,
                                                      side, 0, 0);
        end
        reuse[session] = env.clients[session].make(TYPE_NEW, coid, account, instrument, side,
                                                   QUANTITY, PRICE);
        closing[session] = env.clients[session].make(TYPE_CANCEL, coid, account, instrument, side,
                                                     0, 0);
        order_at(session, first[session], base + session - 1);
        order_at(session, middle[session], base + session + REUSE_LEAD - gap - 1);
        order_at(session, reuse[session], base + session + REUSE_LEAD - 1);
        order_at(session, closing[session], base + session + REUSE_LEAD + closing_gap - 1);
      end

      // End each first order at its offset once its handle is known
      for (int session = 0; session < sessions; session++) begin
        int offset = offsets[(round / 3 + session) % offsets.size()];
        longint slot = base + session + REUSE_LEAD - offset;
        report_seq[session] = 0;
        env.wait_decision(session, first[session].seq_num, first_txn[session]);
        if (!accepted(first_txn[session])) continue;
        case (kind)
          0: report_seq[session] = report_at(EXEC_CANCELLED, first_txn[session], slot);
          1: report_seq[session] = report_at(EXEC_FILL, first_txn[session], slot, QUANTITY);
          default: report_seq[session] = report_at(EXEC_REJECTED, first_txn[session], slot);
        endcase
      end

      for (int session = 0; session < sessions; session++) begin
        env.wait_decision(session, middle[session].seq_num, middle_txn[session]);
        env.wait_decision(session, reuse[session].seq_num, reuse_txn[session]);
        env.wait_decision(session, closing[session].seq_num, closing_txn[session]);
        report_txn[session] = null;
        if (report_seq[session] != 0)
          wait_report(session, report_seq[session], report_txn[session]);
      end

      // Sort the round into its cases
      for (int session = 0; session < sessions; session++) begin
        longint distance;
        if (report_txn[session] == null || reuse_txn[session] == null) continue;
        distance = reuse_txn[session].slot - report_txn[session].slot;
        if (accepted(reuse_txn[session])) begin
          if (distance == 0) hit("COID sent again in the slot of the report that ends its order");
          if (distance == sessions)
            hit("COID sent again in the next slot of its session after the ending report");
          if (distance <= sessions) hit($sformatf("COID sent again at once after %s", kinds[kind]));
          if (accepted(closing_txn[session])) begin
            hit("cancel finds the order that took the COID again");
            if (closing_txn[session].slot - reuse_txn[session].slot == LEDGER_STAGE - 2)
              hit("cancel reads ahead in the cycle that writes the order that took the COID");
          end
        end else if (distance < 0 && reason_of(reuse_txn[session]) == REASON_DUPLICATE_COID) begin
          hit("COID sent again in the slot before the ending report");
        end
        if (kind != 1 && middle_txn[session] != null &&
            middle_txn[session].slot - report_txn[session].slot inside {[0 : sessions]} &&
            reason_of(middle_txn[session]) == REASON_UNKNOWN_ORDER) begin
          hit("cancel in the slot of the report that ends its order or the next");
        end
        if (kind == 1 && accepted(middle_txn[session]) && accepted(reuse_txn[session]) &&
            !same_value && reuse_txn[session].slot - middle_txn[session].slot == gap) begin
          hit("COIDs of one row taken in consecutive records of a session");
        end
      end
      for (int session = 0; session + 1 < sessions; session++) begin
        bit adjacent = accepted(first_txn[session]) && accepted(first_txn[session + 1]) &&
            first_txn[session + 1].slot == first_txn[session].slot + 1;
        if (adjacent && same_value) hit("same COID on two sessions in adjacent slots");
        if (adjacent && !same_value) hit("COIDs of one row taken in adjacent slots");
      end
      for (int session = 0; session < sessions; session++) begin
        for (int other = 0; other < sessions; other++) begin
          if (other == session || same_value || report_txn[other] == null) continue;
          if (!accepted(reuse_txn[session])) continue;
          if (reuse_txn[session].slot - report_txn[other].slot inside {-1, 1})
            hit("COID of one row freed in the slot next to a COID taken");
        end
      end
      env.wait_quiet(8);
      end_every_order();
      if (round % 12 == 11) step($sformatf("%0d rounds of COID reuse done", round + 1));
    end
  endtask

  // A buy filled in full with a sell on the pair around the fill's slot, then the sell filled,
  // which frees the entry, with a buy on the pair around that fill's slot. The position limits
  // refuse the second order of each step when it comes before the fill.
  task pair_rounds();
    int offsets[$] = '{-2, -1, 0, 0, 1, 1, 2, 3};
    int rounds = offsets.size() * pair_instruments.size();
    offsets.shuffle();
    step($sformatf("%0d rounds of fills beside new orders on %0d pairs of one row", rounds,
                   pair_instruments.size()));
    for (int round = 0; round < rounds; round++) begin
      int pair = round % pair_instruments.size();
      int account = pair_accounts[pair];
      u64_t instrument = pair_instruments[pair];
      int session = int'($urandom_range(env.num_sessions - 1));
      int first_offset = offsets[round % offsets.size()];
      int second_offset = offsets[(round + round / offsets.size()) % offsets.size()];
      longint fill_slot;
      longint order_slot;
      int order_session;
      u64_t seq;
      u64_t coid;
      order_rec_t rec;
      szp_txn buy;
      szp_txn sell;
      szp_txn again;
      szp_txn follower;
      szp_txn fill;
      order_rec_t follow;
      longint distance;

      rec = env.clients[session].new_order(account, instrument, SIDE_BUY, QUANTITY, PRICE, coid);
      env.order(session, rec, buy);
      if (!accepted(buy)) begin
        flatten(account, instrument);
        continue;
      end

      // Fill the buy, with a sell on the pair near the fill's slot
      fill_slot = slot_ahead(session, 40);
      order_slot = fill_slot + first_offset;
      order_session = session_of(order_slot);
      seq = report_at(EXEC_FILL, buy, fill_slot, QUANTITY);
      rec = env.clients[order_session].new_order(account, instrument, SIDE_SELL, QUANTITY, PRICE,
                                                 coid);
      order_at(order_session, rec, order_slot - 1);
      env.wait_decision(order_session, rec.seq_num, sell);
      wait_report(session, seq, fill);
      if (sell != null && fill != null) begin
        distance = sell.slot - fill.slot;
        if (accepted(sell) && distance == 0)
          hit("new order in the slot of the fill that ends an order on its pair");
        if (accepted(sell) && distance == 1)
          hit("new order in the slot after the fill that ends an order on its pair");
        if (distance < 0 && reason_of(sell) == REASON_POSITION_SHORT_LIMIT)
          hit("new order in the slot before the fill sees the old position");
      end

      // Fill the sell, which frees the entry, with a buy on the pair near that fill's slot
      if (accepted(sell)) begin
        session = order_session;
        fill_slot = slot_ahead(session, 40);
        order_slot = fill_slot + second_offset;
        order_session = session_of(order_slot);
        seq = report_at(EXEC_FILL, sell, fill_slot, QUANTITY);
        rec = env.clients[order_session].new_order(account, instrument, SIDE_BUY, QUANTITY, PRICE,
                                                   coid);
        order_at(order_session, rec, order_slot - 1);

        // A second buy in the next slot of another session, or the next record of one session,
        // which the first buy's entry must hold back
        order_slot += env.num_sessions > 1 ? 1 : record_gap();
        follow = env.clients[session_of(order_slot)].new_order(account, instrument, SIDE_BUY,
                                                                QUANTITY, PRICE, coid);
        order_at(session_of(order_slot), follow, order_slot - 1);
        env.wait_decision(order_session, rec.seq_num, again);
        env.wait_decision(session_of(order_slot), follow.seq_num, follower);
        wait_report(session, seq, fill);
        if (accepted(again) && follower != null && follower.slot - again.slot <= record_gap() &&
            reason_of(follower) == REASON_POSITION_LONG_LIMIT) begin
          hit("new order on a pair right behind the order that takes its entry");
        end
        if (again != null && fill != null) begin
          distance = again.slot - fill.slot;
          if (accepted(again) && distance == 0)
            hit("entry freed by a fill and taken by a new order in the same slot");
          if (accepted(again) && distance == 1)
            hit("entry freed by a fill and taken by a new order in the next slot");
          if (distance < 0 && reason_of(again) == REASON_POSITION_LONG_LIMIT)
            hit("new order in the slot before the fill that frees its entry sees the old entry");
        end
      end
      env.wait_quiet(8);
      flatten(account, instrument);
      if (round % 16 == 15) step($sformatf("%0d rounds of fills and new orders done", round + 1));
    end
  endtask

  // Insert and delete one instrument of a crowded row while every session sends new orders that
  // name it or its row neighbours back to back
  task instrument_rounds();
    int rounds = 8;
    int sessions = env.num_sessions;
    step($sformatf("%0d rounds of inserts and deletes of instrument %0h among %0d row neighbours",
                   rounds, churned, neighbours.size()));
    for (int round = 0; round < rounds; round++) begin
      bit done = 0;
      szp_test_window windows[$];
      int sent_session[$];
      u64_t sent_seq[$];
      bit sent_churned[$];
      int found = 0;
      int missed = 0;
      bit outcome_at[longint];
      longint previous_slot = 0;
      bit previous_outcome = 0;
      bit have_previous = 0;
      fork
        begin
          int result;
          env.wait_cycles(12 + int'($urandom_range(12)));
          for (int command = 1; command <= 2; command++) begin
            env.instrument_command(command, churned, command == 1 ? CHURN_INDEX : 0, result);
            if (result != env.INSTR_OK) begin
              szp_tb_log::error($sformatf("instrument command %0d on %0h: result %0d", command,
                                          churned, result));
            end else begin
              szp_instrument_event item = env.model.instruments.events[churned][$];
              szp_test_window window = new();
              window.from_cycle = item.from_cycle;
              window.to_cycle = item.to_cycle;
              windows.push_back(window);
            end
            env.wait_cycles(24 + int'($urandom_range(24)));
          end
          done = 1;
        end
        begin
          int count = 0;
          while (!done) begin
            for (int session = 0; session < sessions; session++) begin
              bit on_churned = count % 3 != 2;
              u64_t id = on_churned ? churned : neighbours[(count + session) % neighbours.size()];
              u64_t coid;
              order_rec_t rec = env.clients[session].new_order(1 + session, id, count % 2, 1, PRICE,
                                                               coid);
              env.decided[session].delete(rec.seq_num);
              env.clients[session].send(rec, 0, -1, round % 2 == 1 ? 40 : 0);
              sent_session.push_back(session);
              sent_seq.push_back(u64_t'(rec.seq_num));
              sent_churned.push_back(on_churned);
            end
            count++;
            while (env.order_drivers[0].queue.size() > 1) env.wait_cycles(1);
          end
        end
      join

      // Sort the orders by the command windows their slots fall in
      foreach (sent_seq[k]) begin
        szp_txn txn;
        bit inside_window = 0;
        env.wait_decision(sent_session[k], sent_seq[k], txn);
        if (txn == null) continue;
        foreach (windows[w]) begin
          if (txn.slot >= windows[w].from_cycle && txn.slot <= windows[w].to_cycle)
            inside_window = 1;
        end
        if (sent_churned[k]) begin
          outcome_at[txn.slot] = accepted(txn);
          if (accepted(txn)) found++;
          else if (reason_of(txn) == REASON_UNKNOWN_INSTRUMENT) missed++;
          if (inside_window) hit("order on the instrument while its command is in flight");
        end else if (inside_window && accepted(txn)) begin
          hit("order on a row neighbour while a command works on the row");
        end
      end
      if (found > 0) hit("order on the instrument finds it");
      if (missed > 0) hit("order on the instrument misses it");

      // Look for a change of outcome between orders on the instrument in neighbouring slots
      foreach (outcome_at[slot]) begin
        if (have_previous && slot - previous_slot <= record_gap() &&
            outcome_at[slot] != previous_outcome) begin
          hit("instrument command lands between orders in neighbouring slots");
        end
        previous_slot = slot;
        previous_outcome = outcome_at[slot];
        have_previous = 1;
      end
      step($sformatf("round %0d: %0d orders, %0d on the instrument (%0d found, %0d missed)", round,
                     sent_seq.size(), outcome_at.num(), found, missed));
      env.wait_quiet(8);
      end_every_order();
    end
  endtask

  // Random traffic whose new orders take the COIDs of the row, live or not, with a venue that
  // answers within a few slots, so that COIDs end and are taken again at every distance
  task mixed_traffic(int records);
    int sessions = env.num_sessions;
    u64_t sent[MAX_SESSIONS][$];
    int again = 0;
    step($sformatf("%0d random records per session on the COIDs of the row", records));
    for (int session = 0; session < sessions; session++) begin
      szp_tb_client client = env.clients[session];
      szp_tb_venue venue = env.venues[session];
      venue.enabled = 1;
      venue.delay_min = 4;
      venue.delay_max = 24;
      venue.reject_percent = 10;
      venue.fill_percent = 80;
      venue.partial_percent = 30;
      venue.unsolicited_percent = 100;
      client.cancel_percent = 15;
      client.replace_percent = 10;
      client.duplicate_percent = 0;
      client.bad_field_percent = 0;
      client.quantity_max = 20;
      client.accounts.delete();
      client.instruments.delete();
      for (int index = 0; index < 4; index++) begin
        client.accounts.push_back(1 + index);
        client.instruments.push_back(env.instrument_id(index));
      end
    end
    for (int record = 0; record < records; record++) begin
      for (int session = 0; session < sessions; session++) begin
        szp_tb_client client = env.clients[session];
        order_rec_t rec = client.random_record();
        if (rec.msg_type == TYPE_NEW) begin
          u64_t free[$];

          // Take a COID of the row that the model holds no live order for, if there is one
          for (int k = 0; k < GROUP; k++) begin
            if (env.model.live_order(session, coid_group[session][k]) == null)
              free.push_back(coid_group[session][k]);
          end
          rec.coid = free.size() > 0 ? free[$urandom_range(free.size() - 1)] :
              coid_group[session][$urandom_range(GROUP - 1)];
          for (int k = client.sent.size() - 2; k >= 0; k--) begin
            if (client.sent[k].coid == rec.coid) client.sent.delete(k);
          end
          client.sent[$].coid = rec.coid;
          env.decided[session].delete(rec.seq_num);
          sent[session].push_back(u64_t'(rec.seq_num));
        end
        client.send(rec);
      end
      while (env.order_drivers[0].queue.size() > 2 || env.exec_drivers[0].queue.size() > 8)
        env.wait_cycles(1);
      if (record % 200 == 199) step($sformatf("%0d random records per session sent", record + 1));
    end
    env.wait_quiet();

    // Count new orders that took a COID within a slot of the session after a venue answer on it
    for (int session = 0; session < sessions; session++) begin
      u64_t orders[$] = sent[session];
      szp_txn answers[u64_t] = reports[session];
      foreach (orders[k]) begin
        szp_txn txn;
        order_rec_t out;
        env.wait_decision(session, orders[k], txn);
        if (!accepted(txn)) continue;
        out = txn.out_image;
        foreach (answers[seq]) begin
          szp_txn report = answers[seq];
          exec_rec_t rec = report.exec();
          if (rec.coid != out.coid || txn.slot - report.slot < 0 ||
              txn.slot - report.slot > sessions) continue;
          if (rec.msg_type inside {EXEC_CANCELLED, EXEC_REJECTED, EXEC_FILL}) begin
            hit("random COID of the row taken again at once after a venue answer");
            again++;
            break;
          end
        end
      end
    end
    step($sformatf("%0d new orders took a COID of the row at once after a venue answer", again));
    venue_off();
    end_every_order();
  endtask

  // New orders on every session whose beats often come a cycle late, until the readbacks end
  task late_orders();
    int count = 0;
    while (!readback_done) begin
      for (int session = 0; session < env.num_sessions; session++) begin
        u64_t coid;
        order_rec_t rec = env.clients[session].new_order(
            1 + session, neighbours[(count + session) % neighbours.size()], count % 2, 1,
            PRICE, coid);
        env.clients[session].send(rec, 0, -1, 40);
      end
      count++;
      while (env.order_drivers[0].queue.size() > 1) env.wait_cycles(1);
    end
  endtask

  // Note the cycles in which an order stream holds five beats of a record and presents no sixth
  task watch_late_beats();
    while (!readback_done) begin
      env.wait_cycles(1);
      for (int session = 0; session < env.num_sessions; session++) begin
        szp_txn current = env.order_inputs[session].current;
        if (current != null && current.beats.size() == RECORD_BEATS - 1 &&
            !env.order_inputs[session].vif.tvalid) begin
          late_beats.push_back(env.cycle);
        end
      end
    end
  endtask

  function bit late_beat_since(longint from_cycle);
    foreach (late_beats[k]) if (late_beats[k] >= from_cycle) return 1;
    return 0;
  endfunction

  // Read back an account ledger and an order state that do not change while orders arrive with
  // late beats
  task ledger_readbacks(int reads);
    int account = 7;
    int wrong = 0;
    u64_t coid;
    szp_txn order;
    step($sformatf("%0d readbacks of an account and an order while orders arrive with late beats",
                   reads));
    env.order(0, env.clients[0].new_order(account, env.instrument_id(7), SIDE_SELL, 2, PRICE, coid),
              order);
    if (!accepted(order)) begin
      szp_tb_log::error("the order to read back was refused");
      return;
    end
    send_exec(0, szp_tb_records::report(EXEC_FILL, 0, env.venues[0].next_seq++,
                                        STRAY_COID + u64_t'(strays++), account,
                                        env.instrument_id(5), SIDE_BUY, 0, 0, 4, PRICE));
    env.wait_quiet(8);
    readback_done = 0;
    late_beats.delete();
    fork
      begin
        for (int read = 0; read < reads; read++) begin
          bit found;
          bit differs;
          logic [LIMIT_ENTRY_W-1:0] data;
          longint from_cycle = env.cycle;
          order_rec_t out = order.out_image;
          szp_model_account row = env.model.account_row(account);
          szp_model_order state = env.model.orders[int'(out.handle)];
          if (read % 2 == 0) begin
            env.read_row(0, account, 0, 16, found, data);
            differs = !found || wide_t'(data[127:0]) != row.open_buy ||
                wide_t'(data[255:128]) != row.open_sell ||
                wide_t'($signed(data[383:256])) != row.net || wide_t'(data[511:384]) != row.gross;
          end else begin
            env.read_row(2, int'(out.handle), 0, 16, found, data);
            differs = data[4:0] != {2'b00, state.sell, state.live, 1'b1} ||
                data[15:8] != 8'(state.generation) || data[39:24] != 16'(account) ||
                data[135:72] != state.coid ||
                wide_t'(data[455:360]) != szp_gate_model::reserved_notional(state) ||
                wide_t'(data[487:456]) != szp_gate_model::reserved_quantity(state);
          end
          if (differs && wrong++ < 5) begin
            szp_tb_log::error($sformatf(
                "readback of table %0d from cycle %0d differs from the model",
                read % 2 == 0 ? 0 : 2, from_cycle));
          end
          if (late_beat_since(from_cycle))
            hit("account or order read back while an order's last beat comes late");
          late_beats.delete();
        end
        readback_done = 1;
      end
      late_orders();
      watch_late_beats();
    join
    step($sformatf("%0d of %0d readbacks differ from the model", wrong, reads));
    env.wait_quiet(8);
    end_every_order();
  endtask

  // Read back a pair whose row does not change while every session sends new orders whose beats
  // often come a cycle late, so that the preview of a slot can show an order that misses it
  task readback_rounds(int reads);
    int account = 6;
    u64_t instrument = env.instrument_id(6);
    u64_t key = szp_gate_model::entry_key(account, instrument);
    int wrong = 0;
    step($sformatf("%0d readbacks of one pair while orders arrive with late beats", reads));
    send_exec(0, szp_tb_records::report(EXEC_FILL, 0, env.venues[0].next_seq++,
                                        STRAY_COID + u64_t'(strays++), account, instrument,
                                        SIDE_BUY, 0, 0, 3, PRICE));
    env.wait_quiet(8);
    readback_done = 0;
    late_beats.delete();
    fork
      begin
        for (int read = 0; read < reads; read++) begin
          bit found;
          logic [LIMIT_ENTRY_W-1:0] data;
          longint from_cycle = env.cycle;
          szp_model_entry entry = env.model.entries.exists(key) ? env.model.entries[key] : null;
          env.read_row(1, account, instrument, 12, found, data);
          if (entry == null) begin
            szp_tb_log::error("the read-back pair has no entry in the model");
          end else if (!found || wide_t'($signed(data[63:0])) != entry.position ||
                       wide_t'(data[127:64]) != entry.open_buy_qty ||
                       wide_t'(data[191:128]) != entry.open_sell_qty ||
                       wide_t'($signed(data[383:256])) != entry.net) begin
            if (wrong++ < 5) begin
              szp_tb_log::error($sformatf(
                  "readback from cycle %0d: hit %0b P %0d OB %0d OS %0d net %0d, model %0d %0d",
                  from_cycle, found, $signed(data[63:0]), data[127:64], data[191:128],
                  $signed(data[383:256]), entry.position, entry.net));
            end
          end
          if (late_beat_since(from_cycle))
            hit("pair read back while an order's last beat comes late");
          late_beats.delete();
        end
        readback_done = 1;
      end
      late_orders();
      watch_late_beats();
    join
    step($sformatf("%0d of %0d readbacks differ from the model", wrong, reads));
    env.wait_quiet(8);
    end_every_order();
  endtask

  task run();
    int readbacks = 0;
    int ledger_reads = 48;
    int mixed = 600;
    void'($value$plusargs("readbacks=%d", readbacks));
    void'($value$plusargs("ledger_readbacks=%d", ledger_reads));
    void'($value$plusargs("mixed=%d", mixed));
    collecting = 1;
    fork
      collect_reports();
    join_none
    set_up();

    require("COID sent again in the slot of the report that ends its order");
    require("COID sent again in the next slot of its session after the ending report");
    require("COID sent again at once after a venue cancel");
    require("COID sent again at once after a fill");
    require("COID sent again at once after a venue reject");
    require("COID sent again in the slot before the ending report");
    require("cancel finds the order that took the COID again");
    require("cancel reads ahead in the cycle that writes the order that took the COID");
    require("COIDs of one row taken in consecutive records of a session");
    require("cancel in the slot of the report that ends its order or the next");
    if (env.num_sessions > 1) begin
      require("same COID on two sessions in adjacent slots");
      require("COIDs of one row taken in adjacent slots");
      require("COID of one row freed in the slot next to a COID taken");
    end
    require("new order in the slot of the fill that ends an order on its pair");
    require("new order in the slot after the fill that ends an order on its pair");
    require("new order in the slot before the fill sees the old position");
    require("entry freed by a fill and taken by a new order in the same slot");
    require("entry freed by a fill and taken by a new order in the next slot");
    require("new order in the slot before the fill that frees its entry sees the old entry");
    require("new order on a pair right behind the order that takes its entry");
    require("order on the instrument while its command is in flight");
    require("order on a row neighbour while a command works on the row");
    require("order on the instrument finds it");
    require("order on the instrument misses it");
    require("instrument command lands between orders in neighbouring slots");

    if (ledger_reads > 0)
      require("account or order read back while an order's last beat comes late");
    if (readbacks > 0) require("pair read back while an order's last beat comes late");
    if (mixed > 0) require("random COID of the row taken again at once after a venue answer");

    coid_rounds();
    pair_rounds();
    instrument_rounds();
    if (mixed > 0) mixed_traffic(mixed);
    if (ledger_reads > 0) ledger_readbacks(ledger_reads);
    if (readbacks > 0) readback_rounds(readbacks);

    // Report and check the cases
    foreach (cases[name]) step($sformatf("case reached %0d times: %s", cases[name], name));
    foreach (required[k]) expect_reached(cases.exists(required[k]), required[k]);
    collecting = 0;
    env.finish_checks();
  endtask
endclass
