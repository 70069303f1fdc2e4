// Reference updates held on s_ref

// Bursts of reference updates sent back to back into order traffic that reads the reference
// table in eight cycles out of twelve. Session s completes its orders at base+s-3+6m, so the
// slots of all sessions fill cycles base+12j to base+12j+7 and leave the next four empty. The
// first update of each burst completes at a phase of that pattern that the test sweeps.
class szp_test_reference_hold extends szp_test;
  localparam int INSTRUMENTS = 4;
  localparam longint LOW = 1000;
  localparam longint HIGH = 2000;
  localparam longint PERIOD = 12;

  longint base;
  longint level[INSTRUMENTS];
  bit cleared[INSTRUMENTS];
  int updates;
  int clears;
  int phased;
  int unphased;
  int bursts_by_phase[PERIOD];
  int holds_by_phase[PERIOD];
  bit traffic_done;
  int used = 2;
  int commands;

  // Orders sent, for the price each one saw
  int order_session[$];
  u64_t order_seq[$];
  int order_index[$];
  longint order_price[$];

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // Flip the instrument to its other level, or clear it now and then
  function void next_update(int index, longint done_cycle);
    if (!cleared[index] && $urandom_range(19) == 0) begin
      cleared[index] = 1;
      clears++;
      env.send_reference(index, 0, 1, done_cycle);
    end else begin
      level[index] = cleared[index] ? ($urandom_range(1) ? LOW : HIGH)
                                    : (level[index] == LOW ? HIGH : LOW);
      cleared[index] = 0;
      env.send_reference(index, level[index], 0, done_cycle);
    end
    updates++;
  endfunction

  // Keep each session's driver fed, so that its orders stay six cycles apart
  task feed_orders(int session, int orders);
    u64_t coid;
    order_rec_t rec;
    for (int sent = 0; sent < orders; sent++) begin
      int index = int'($urandom_range(used - 1));
      longint price = $urandom_range(1) ? LOW : HIGH;
      while (env.order_drivers[session].queue.size() >= 3) @(posedge env.misc.clk);
      rec = env.clients[session].new_order(int'($urandom_range(7)), env.instrument_id(index),
                                          int'($urandom_range(1)), 1, price, coid);
      env.send_order(session, rec, 0, sent == 0 ? base + session - 3 : -1);
      order_session.push_back(session);
      order_seq.push_back(rec.seq_num);
      order_index.push_back(index);
      order_price.push_back(price);
    end
    while (!env.order_drivers[session].idle()) @(posedge env.misc.clk);
  endtask

  // Count order completions on the phase of their session
  task watch_phase();
    longint seen[MAX_SESSIONS];
    foreach (seen[session]) seen[session] = -1;
    while (!traffic_done) begin
      @(posedge env.misc.clk);
      for (int session = 0; session < env.num_sessions; session++) begin
        longint done_cycle = env.order_inputs[session].last_done;
        if (done_cycle < base - 6 || done_cycle == seen[session]) continue;
        seen[session] = done_cycle;
        if ((done_cycle - (base + session - 3)) % 6 == 0) phased++;
        else unphased++;
      end
    end
  endtask

  task send_bursts();
    int phase = 0;
    while (!traffic_done) begin
      longint target = env.cycle + 24;
      int burst = int'($urandom_range(5, 3));
      int holds = env.reference_input.hold_runs;
      int index = int'($urandom_range(used - 1));
      target += (phase - (target - base) % PERIOD + PERIOD) % PERIOD;

      // The second update names another instrument, so that orders can show the first one still
      // waiting. After that the same instrument comes twice in a row half the time, so that a lost
      // or swapped update shows.
      for (int update = 0; update < burst; update++) begin
        if (update == 1 && used > 1) index = (index + 1 + int'($urandom_range(used - 2))) % used;
        else if (update > 1 && $urandom_range(1)) index = int'($urandom_range(used - 1));
        next_update(index, update == 0 ? target : -1);
      end
      while (!env.reference_driver.idle()) @(posedge env.misc.clk);
      env.wait_cycles(int'($urandom_range(12)));
      bursts_by_phase[phase]++;
      holds_by_phase[phase] += env.reference_input.hold_runs - holds;
      phase = (phase + 1) % int'(PERIOD);
    end
  endtask

  // Latest order completion, relative to T_ref, that saw the state before each update, and the
  // earliest that saw the update, by the phase of T_ref
  task report_visibility();
    int old_latest[PERIOD];
    int new_earliest[PERIOD];
    foreach (old_latest[phase]) begin
      old_latest[phase] = -100;
      new_earliest[phase] = 100;
    end
    foreach (order_seq[k]) begin
      szp_txn txn;
      order_rec_t out;
      szp_reference_update items[$];
      int reason;
      if (!env.decided[order_session[k]].exists(order_seq[k][31:0])) continue;
      txn = env.decided[order_session[k]][order_seq[k][31:0]];
      if (txn == null) continue;
      out = txn.out_image;
      reason = txn.on_reject_port ? int'(out.reason) : 0;
      items = env.model.references.updates[order_index[k]];
      for (int position = 1; position < items.size(); position++) begin
        szp_reference_update previous = items[position-1];
        szp_reference_update item = items[position];
        int offset = int'(txn.done_cycle - item.done_cycle);
        int phase = int'(((item.done_cycle - base) % PERIOD + PERIOD) % PERIOD);
        bit saw_new;
        bit saw_old;
        if (item.done_cycle < base || offset < -12 || offset > 40) continue;
        if (position + 1 < items.size() && txn.done_cycle >= items[position+1].done_cycle - 5)
          continue;
        saw_new = shows_state(item, reason, order_price[k]);
        saw_old = shows_state(previous, reason, order_price[k]);
        if (saw_new == saw_old) continue;

        // An order soon after the update before may still see the state two updates back
        if (saw_new && txn.done_cycle < previous.done_cycle + 16) continue;
        if (saw_old && offset > old_latest[phase]) old_latest[phase] = offset;
        if (saw_new && offset < new_earliest[phase]) new_earliest[phase] = offset;
      end
    end
    for (int phase = 0; phase < PERIOD; phase++) begin
      step($sformatf("phase %0d: old price seen up to T_ref + %0d, new price from T_ref + %0d", phase,
                     old_latest[phase], new_earliest[phase]));
    end
  endtask

  static function bit shows_state(szp_reference_update item, int reason, longint price);
    if (item.clear) return reason == REASON_NO_REFERENCE;
    if (longint'($signed(item.price)) == price) return reason == REASON_NONE;
    return reason == REASON_PRICE_COLLAR;
  endfunction

  // Insert and delete spare instruments while the updates flow
  task run_commands();
    int spare = 0;
    while (!traffic_done) begin
      u64_t id = u64_t'(32'h5000_0000 + spare * 104729);
      env.insert_instrument(id, INSTRUMENTS + spare % INSTRUMENTS);
      env.delete_instrument(id);
      spare++;
      commands += 2;
    end
  endtask

  // An order reads the reference table at or after its slot S. When it shows the state from
  // before update X, X was still waiting after S. If the next update Y on s_ref completed at or
  // before S, X and Y both waited in cycle T_Y+1, and the hold rule needs tready low there.
  int pairs_shown;
  int pairs_held;
  int pairs_missed;

  task check_waiting_pairs();
    longint done_cycles[$];
    foreach (env.model.references.updates[index]) begin
      foreach (env.model.references.updates[index][position])
        done_cycles.push_back(env.model.references.updates[index][position].done_cycle);
    end
    done_cycles.sort();
    foreach (order_seq[k]) begin
      szp_txn txn;
      order_rec_t out;
      szp_reference_update items[$];
      int reason;
      if (!env.decided[order_session[k]].exists(order_seq[k][31:0])) continue;
      txn = env.decided[order_session[k]][order_seq[k][31:0]];
      if (txn == null) continue;
      out = txn.out_image;
      reason = txn.on_reject_port ? int'(out.reason) : 0;
      items = env.model.references.updates[order_index[k]];
      for (int position = 1; position < items.size(); position++) begin
        szp_reference_update update_x = items[position];
        longint next_done[$];
        longint done_y;
        if (update_x.done_cycle >= txn.slot) break;
        if (position + 1 < items.size() && items[position+1].done_cycle <= txn.out_last_cycle)
          continue;
        if (!shows_state(items[position-1], reason, order_price[k])) continue;
        if (shows_state(update_x, reason, order_price[k])) continue;
        next_done = done_cycles.find_first(x) with (x > update_x.done_cycle);
        if (next_done.size() == 0) continue;
        done_y = next_done[0];
        if (done_y > txn.slot) continue;
        pairs_shown++;
        if (!env.reference_input.ready_history.exists(done_y + 1)) continue;
        if (!env.reference_input.ready_history[done_y + 1]) begin
          pairs_held++;
          continue;
        end
        pairs_missed++;
        if (pairs_missed <= 5) begin
          szp_tb_log::error($sformatf(
              "s_ref_tready high at cycle %0d with two updates waiting: the update of cycle %0d waited past the slot %0d of an order (session %0d, sequence %0d) that saw the price before it, and the next update completed at cycle %0d",
              done_y + 1, update_x.done_cycle, txn.slot, order_session[k], order_seq[k], done_y));
        end
      end
    end
  endtask

  task run();
    int orders = 600;
    bit with_commands = $test$plusargs("hold_commands");
    int references_before;
    string spread = "";
    szp_instrument_entry entry;
    szp_txn txn;
    void'($value$plusargs("records=%d", orders));
    void'($value$plusargs("hold_instruments=%d", used));
    bring_up(8, INSTRUMENTS);
    for (int index = 0; index < INSTRUMENTS; index++) begin
      entry = env.open_instrument();
      entry.needs_reference = 1;
      entry.collar_bps = 100;
      env.stage_instrument(index, entry);
    end
    env.commit_and_settle();

    step("first price of every instrument");
    for (int index = 0; index < INSTRUMENTS; index++) begin
      level[index] = LOW;
      env.send_reference(index, LOW);
    end
    env.wait_quiet();
    references_before = env.board.references_done;
    env.reference_input.keep_history = 1;

    // Start the pattern on a multiple of 12
    base = env.cycle + 40;
    base += (PERIOD - base % PERIOD) % PERIOD;
    step($sformatf("%0d orders on each of %0d sessions from cycle %0d, with bursts of updates",
                   orders, env.num_sessions, base));
    fork
      begin
        fork
          feed_orders(0, orders);
          if (env.num_sessions > 1) feed_orders(1, orders);
          if (env.num_sessions > 2) feed_orders(2, orders);
          if (env.num_sessions > 3) feed_orders(3, orders);
        join
        traffic_done = 1;
      end
      watch_phase();
      send_bursts();
      if (with_commands) run_commands();
    join
    env.wait_quiet();

    step("probe the last level of every instrument");
    for (int index = 0; index < INSTRUMENTS; index++) begin
      longint other = level[index] == LOW ? HIGH : LOW;
      new_order(0, 0, env.instrument_id(index), 0, 1, level[index],
                cleared[index] ? REASON_NO_REFERENCE : REASON_NONE, "order at the last level", txn);
      new_order(0, 0, env.instrument_id(index), 0, 1, other,
                cleared[index] ? REASON_NO_REFERENCE : REASON_PRICE_COLLAR,
                "order at the other level", txn);
    end

    for (int phase = 0; phase < PERIOD; phase++) begin
      spread = {spread, $sformatf(" %0d:%0d/%0d", phase, holds_by_phase[phase],
                                  bursts_by_phase[phase])};
    end
    step($sformatf("%0d updates (%0d clears) taken, %0d dropped", env.board.references_done -
                   references_before, clears, env.board.references_dropped));
    if (with_commands) step($sformatf("%0d instrument commands ran during the bursts", commands));
    step($sformatf("order completions on their phase: %0d, off it: %0d", phased, unphased));
    report_visibility();
    step($sformatf("holds by burst phase (holds/bursts):%s", spread));
    check_waiting_pairs();
    step($sformatf("orders showed two updates waiting %0d times, s_ref held in %0d of them, not in %0d",
                   pairs_shown, pairs_held, pairs_missed));
    step($sformatf("s_ref held with two updates waiting in %0d runs, %0d cycles, longest %0d",
                   env.reference_input.hold_runs, env.reference_input.stalls_waiting,
                   env.reference_input.hold_longest));
    if (env.board.references_done - references_before != updates ||
        env.board.references_dropped != 0) begin
      szp_tb_log::error($sformatf("%0d updates sent, %0d taken and %0d dropped", updates,
                                  env.board.references_done - references_before,
                                  env.board.references_dropped));
    end
    expect_reached(phased > 0 && unphased * 20 <= phased, "orders on the eight-of-twelve pattern");
    expect_reached(pairs_shown > 0, "two updates waiting, shown by an order");
    expect_reached(env.reference_input.hold_runs > 0, "s_ref held with two updates waiting");
    env.finish_checks();
  endtask
endclass
