// Full-rate traffic, commit timing, duplicate COIDs and capacity

// Order as the traffic venue holds it
class szp_traffic_order;
  order_rec_t rec;
  longint quantity;
  longint filled;
  longint price;
  longint new_quantity;
  longint new_price;
  bit replace_pending;
  bit cancel_pending;
  bit acked;
  bit done;
endclass

typedef enum int {
  TRAFFIC_FILL,
  TRAFFIC_PARTIAL,
  TRAFFIC_REJECT,
  TRAFFIC_EXPIRE,
  TRAFFIC_CANCEL_ANSWER,
  TRAFFIC_REPLACE_ANSWER
} traffic_action_e;

class szp_traffic_action;
  longint due;
  traffic_action_e kind;
  szp_traffic_order order;
endclass

// Venue that gives every order one outcome and fills idle report slots with acknowledgements
class szp_traffic_venue;
  szp_tb_env env;
  int session;
  szp_traffic_action actions[$];
  szp_traffic_order book[int];
  szp_traffic_order unacked[$];
  int reports;
  int acks;
  int idle_slots;

  function new(szp_tb_env env, int session);
    this.env = env;
    this.session = session;
  endfunction

  static function int key_of(order_rec_t rec);
    return int'({rec.handle, rec.generation});
  endfunction

  function void schedule(traffic_action_e kind, szp_traffic_order order, longint due);
    szp_traffic_action action = new();
    int position = actions.size();
    action.kind  = kind;
    action.order = order;
    action.due   = due;
    while (position > 0 && actions[position-1].due > due) position--;
    actions.insert(position, action);
  endfunction

  function longint delay(int low, int high);
    return longint'(low + int'($urandom_range(high - low)));
  endfunction

  // Every forwarded record gets at most one answer
  function void forwarded(order_rec_t rec, longint cycle);
    int key = key_of(rec);
    int roll = int'($urandom_range(99));
    szp_traffic_order order;
    case (rec.msg_type)
      TYPE_NEW: begin
        order = new();
        order.rec = rec;
        order.quantity = rec.quantity;
        order.price = $signed(rec.price);
        book[key] = order;
        unacked.push_back(order);
        if (roll < 6) schedule(TRAFFIC_REJECT, order, cycle + delay(20, 200));
        else if (roll < 14) schedule(TRAFFIC_PARTIAL, order, cycle + delay(20, 300));
        else if (roll < 76) schedule(TRAFFIC_FILL, order, cycle + delay(20, 400));
        else schedule(TRAFFIC_EXPIRE, order, cycle + delay(2000, 6000));
      end
      TYPE_CANCEL: begin
        if (book.exists(key)) begin
          book[key].cancel_pending = 1;
          schedule(TRAFFIC_CANCEL_ANSWER, book[key], cycle + delay(60, 300));
        end
      end
      TYPE_REPLACE: begin
        if (book.exists(key)) begin
          book[key].replace_pending = 1;
          book[key].new_quantity = rec.quantity;
          book[key].new_price = $signed(rec.price);
          schedule(TRAFFIC_REPLACE_ANSWER, book[key], cycle + delay(60, 300));
        end
      end
      default: ;
    endcase
  endfunction

  function void send(logic [7:0] msg_type, szp_traffic_order order, longint quantity = 0,
                     longint price = 0);
    exec_rec_t report = szp_tb_records::report(
        msg_type,
        session,
        env.venues[session].next_seq++,
        order.rec.coid,
        order.rec.account,
        order.rec.instrument,
        order.rec.side,
        order.rec.handle,
        order.rec.generation,
        quantity,
        price
    );
    env.send_report(session, report);
    reports++;
  endfunction

  function void settle(szp_traffic_order order);
    if (order.filled >= order.quantity && !order.replace_pending && !order.cancel_pending) begin
      order.done = 1;
      book.delete(key_of(order.rec));
    end
  endfunction

  function void finish(szp_traffic_order order);
    order.done = 1;
    book.delete(key_of(order.rec));
  endfunction

  // Carry out one action, returning whether it sent a report
  function bit act(szp_traffic_action action, longint cycle);
    szp_traffic_order order = action.order;
    longint leaves = order.quantity - order.filled;
    case (action.kind)
      TRAFFIC_REJECT, TRAFFIC_EXPIRE: begin
        if (order.done) return 0;
        send(action.kind == TRAFFIC_REJECT ? EXEC_REJECTED : EXEC_CANCELLED, order);
        finish(order);
      end
      TRAFFIC_PARTIAL: begin
        if (order.done || leaves <= 1) return 0;
        order.filled += 1 + longint'($urandom_range(int'(leaves) - 2));
        send(EXEC_PARTIAL_FILL, order, order.filled - (order.quantity - leaves), order.price);
        schedule(TRAFFIC_FILL, order, cycle + delay(20, 300));
      end
      TRAFFIC_FILL: begin
        if (order.done || leaves <= 0) return 0;
        order.filled = order.quantity;
        send(EXEC_FILL, order, leaves, order.price);
        settle(order);
      end
      TRAFFIC_CANCEL_ANSWER: begin
        order.cancel_pending = 0;
        if (order.done || $urandom_range(9) == 0) begin
          send(EXEC_CANCEL_REJECTED, order);
          if (!order.done) settle(order);
        end else begin
          send(EXEC_CANCELLED, order);
          finish(order);
        end
      end
      default: begin
        order.replace_pending = 0;
        if (order.done || $urandom_range(4) == 0) begin
          send(EXEC_REPLACE_REJECTED, order);
          if (!order.done) settle(order);
        end else begin
          send(EXEC_REPLACED, order);
          order.quantity = order.new_quantity;
          order.price = order.new_price;
          settle(order);
          if (!order.done && $urandom_range(1) == 0)
            schedule(TRAFFIC_FILL, order, cycle + delay(20, 300));
        end
      end
    endcase
    return 1;
  endfunction

  // Send a due answer when the stream has room, else an acknowledgement
  function void tick(longint cycle);
    if (env.exec_drivers[session].queue.size() > 0) return;
    while (actions.size() > 0 && actions[0].due <= cycle) begin
      if (act(actions.pop_front(), cycle)) return;
    end
    while (unacked.size() > 0) begin
      szp_traffic_order order = unacked.pop_front();
      if (!order.done && !order.acked) begin
        order.acked = 1;
        send(EXEC_ACK, order);
        acks++;
        return;
      end
    end
    idle_slots++;
  endfunction
endclass

// Every session at full rate on s_ord and s_exe, with commits throughout
class szp_test_throughput extends szp_test;
  szp_traffic_venue venues[MAX_SESSIONS];
  u64_t pending[MAX_SESSIONS][$];
  int round_account[$];
  int sent[MAX_SESSIONS];
  int stall_cycles;
  int stall_by_stream[string];
  int commits;
  bit counting;
  bit traffic_done;
  int accounts;
  int instruments;
  int sessions;

  function new(szp_tb_env env);
    super.new(env);
    accounts = 16;
    instruments = 16;
    sessions = env.num_sessions;
    void'($value$plusargs("traffic_sessions=%d", sessions));
  endfunction

  // One record of the given round, where every session shares the round's account
  function order_rec_t next_record(int session, int round);
    szp_tb_client client = env.clients[session];
    szp_tb_sent_order target;
    int roll = int'($urandom_range(99));
    u64_t coid;
    order_rec_t rec;
    if (roll < 28) begin
      target = client.pick_target();
      if (target != null) begin
        if (roll < 14) return client.cancel_of(target);
        rec = client.replace_of(target, 1 + longint'($urandom_range(99)), client.random_price());
        target.quantity = rec.quantity;
        return rec;
      end
    end
    rec = client.new_order(round_account[round], env.instrument_id($urandom_range(instruments - 1)),
                           int'($urandom_range(1)), 1 + longint'($urandom_range(99)),
                           client.random_price(), coid);
    if (roll >= 98 && client.sent.size() > 1) begin
      rec.coid = client.sent[$urandom_range(client.sent.size() - 2)].coid;
      void'(client.sent.pop_back());
    end
    return rec;
  endfunction

  // Count every cycle in which a source waits on a low tready
  task count_stalls();
    forever begin
      @(posedge env.misc.clk);
      if (!counting || env.misc.rst) continue;
      for (int session = 0; session < sessions; session++) begin
        if (env.order_inputs[session].vif.tvalid && !env.order_inputs[session].vif.tready) begin
          stall_cycles++;
          stall_by_stream[env.order_inputs[session].name]++;
        end
        if (env.exec_inputs[session].vif.tvalid && !env.exec_inputs[session].vif.tready) begin
          stall_cycles++;
          stall_by_stream[env.exec_inputs[session].name]++;
        end
      end
    end
  endtask

  // Restage one account or instrument and commit, again and again while orders flow
  task commit_loop();
    while (!traffic_done) begin
      longint data_cycle;
      int pick = int'($urandom_range(accounts + instruments - 1));
      if (pick < accounts) begin
        szp_account_entry entry = env.open_account();
        if ($urandom_range(1) == 0) begin
          szp_model_account row = env.model.account_row(pick);
          entry.open_buy  = 96'(row.open_buy + wide_t'($urandom_range(2_000_000)));
          entry.open_sell = 96'(row.open_sell + wide_t'($urandom_range(2_000_000)));
        end
        env.stage_account(pick, entry);
      end else begin
        szp_instrument_entry entry = env.open_instrument();
        if ($urandom_range(1) == 0) entry.max_quantity = 32'(20 + $urandom_range(60));
        env.stage_instrument(pick - accounts, entry);
      end
      env.commit(data_cycle);
      commits++;
      env.wait_cycles(int'(500 + $urandom_range(1500)));
    end
  endtask

  // Feed both streams of every session and pass forwarded records to the venues
  task feed(int records);
    int quota = records / sessions;
    int report_at = 5000;
    bit busy = 1;
    while (busy) begin
      @(posedge env.misc.clk);
      busy = 0;
      for (int session = 0; session < sessions; session++) begin
        if (sent[session] < quota) begin
          busy = 1;
          if (env.order_drivers[session].queue.size() == 0) begin
            order_rec_t rec;
            if (sent[session] == round_account.size()) begin
              round_account.push_back(int'($urandom_range(accounts - 1)));
            end
            rec = next_record(session, sent[session]);
            env.send_order(session, rec);
            pending[session].push_back(rec.seq_num);
            sent[session]++;
          end
        end
        while (pending[session].size() > 0 && env.decided[session].exists(pending[session][0])) begin
          u64_t seq = pending[session].pop_front();
          szp_txn txn = env.decided[session][seq];
          env.decided[session].delete(seq);
          if (txn != null && !txn.on_reject_port) venues[session].forwarded(txn.out_image, env.cycle);
        end
        if (pending[session].size() > 0) busy = 1;
        venues[session].tick(env.cycle);
      end
      if (sent[0] >= report_at) begin
        step($sformatf("%0d records sent on every session, %0d commits", sent[0], commits));
        report_at += 5000;
      end
    end
  endtask

  task run();
    int records = 20000;
    longint first_cycle;
    longint last_cycle;
    int reports = 0;
    int acks = 0;
    int idle_slots = 0;
    void'($value$plusargs("records=%d", records));
    venue_off();
    bring_up(accounts, instruments);
    for (int session = 0; session < sessions; session++) venues[session] = new(env, session);

    step($sformatf(
         "%0d records on %0d sessions at full rate, every source and sink always ready",
         records,
         sessions
         ));
    fork
      count_stalls();
    join_none
    counting = 1;
    first_cycle = env.cycle;
    fork
      begin
        feed(records);
        traffic_done = 1;
      end
      commit_loop();
    join
    last_cycle = env.cycle;
    counting = 0;
    env.wait_quiet();

    for (int session = 0; session < sessions; session++) begin
      reports += venues[session].reports;
      acks += venues[session].acks;
      idle_slots += venues[session].idle_slots;
    end
    step($sformatf(
         "throughput: %0d orders and %0d reports (%0d acknowledgements) in %0d cycles, %0d commits",
         env.board.orders_done,
         reports,
         acks,
         last_cycle - first_cycle,
         commits
         ));
    step($sformatf(
         "throughput: %0d cycles with tvalid high and tready low, latency min %0d max %0d",
         stall_cycles,
         env.board.latency_min,
         env.board.latency_max
         ));
    foreach (stall_by_stream[name]) step($sformatf("  %s held %0d cycles", name, stall_by_stream[name]));
    if (stall_cycles != 0) szp_tb_log::error($sformatf("%0d cycles of backpressure", stall_cycles));
    if (env.board.orders_done != records - records % sessions) begin
      szp_tb_log::error($sformatf("%0d records sent, %0d decided", records, env.board.orders_done));
    end
    if (env.board.stalled_count != 0) begin
      szp_tb_log::error($sformatf(
                        "%0d decisions out of arrival order or behind a sink", env.board.stalled_count));
    end
    expect_reached(env.board.capacity_rejects == 0, "no capacity reject");
    expect_reached(commits >= 2, "commits during the traffic");
    env.finish_checks();
  endtask
endclass

// Helpers for records placed on exact completion cycles
virtual class szp_test_timed extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // Send an order to complete in a given cycle without waiting for its decision
  function void order_at(int session, order_rec_t rec, longint done_cycle);
    env.decided[session].delete(rec.seq_num);
    env.clients[session].send(rec, 0, done_cycle);
  endfunction

  // Wait for a decision and check its reason and latency
  task decision_of(int session, order_rec_t rec, int reason, string what, output szp_txn txn);
    env.wait_decision(session, rec.seq_num, txn);
    expect_reason(txn, reason, what);
    if (txn != null && txn.out_first_cycle - txn.done_cycle != LATENCY) begin
      szp_tb_log::error($sformatf(
                        "%s: decision at T+%0d", what, txn.out_first_cycle - txn.done_cycle));
    end
  endtask

  function order_rec_t new_with(int session, u64_t coid, int account, int instrument, int side,
                                longint quantity, longint price = 1000);
    return env.clients[session].make(TYPE_NEW, coid, account, env.instrument_id(instrument), side,
                                     quantity, price);
  endfunction
endclass

// A commit during the fourth beat of a record, on every session
class szp_test_commit_fourth_beat extends szp_test_timed;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // Check reason, epoch and latency against the commit rule
  task judge(int session, order_rec_t rec, longint commit_cycle, u64_t epoch, bit tight_before,
             bit tight_after, output longint offset);
    szp_txn txn;
    order_rec_t out;
    bit after;
    offset = -1000;
    env.wait_decision(session, rec.seq_num, txn);
    if (txn == null) return;
    offset = txn.done_cycle - commit_cycle;
    after = offset >= COMMIT_LAG;
    expect_reason(txn, (after ? tight_after : tight_before) ? REASON_MAX_QUANTITY : REASON_NONE,
                  $sformatf("session %0d, record ending %0d cycles after the commit", session,
                            offset));
    out = txn.out_image;
    if (out.epoch != 32'(epoch + u64_t'(after))) begin
      szp_tb_log::error($sformatf("session %0d: epoch %0d stamped %0d cycles after the commit, expected %0d",
                                  session, out.epoch, offset, epoch + u64_t'(after)));
    end
    if (txn.out_first_cycle - txn.done_cycle != LATENCY) begin
      szp_tb_log::error($sformatf("session %0d: decision at T+%0d", session,
                                  txn.out_first_cycle - txn.done_cycle));
    end
  endtask

  task run();
    szp_instrument_entry open;
    szp_instrument_entry tight;
    order_rec_t first[MAX_SESSIONS];
    order_rec_t second[MAX_SESSIONS];
    longint target;
    longint commit_cycle;
    u64_t epoch;
    int lag = 1;
    int hits[int];
    int fourth[MAX_SESSIONS];
    bit tight_before = 0;
    bit tight_after;
    string where;
    venue_off();
    bring_up(4, 4);
    open = env.open_instrument();
    tight = env.open_instrument();
    tight.max_quantity = 50;

    // Sessions one at a time, then all of them completing together
    for (int round = 0; round < 4 * (env.num_sessions + 1); round++) begin
      int only = round % (env.num_sessions + 1);
      bit every = only == env.num_sessions;
      longint offset;
      tight_after = round % 2 == 0;
      env.stage_instrument(0, tight_after ? tight : open);
      epoch = env.model.epoch_at(env.cycle);
      target = env.cycle + 60;
      for (int session = 0; session < env.num_sessions; session++) begin
        if (!every && session != only) continue;
        first[session] = new_with(session, 64'h4000 + u64_t'(8 * round + session), 0, 0, 0, 100);
        second[session] = new_with(session, 64'h8000 + u64_t'(8 * round + session), 1, 0, 1, 100);
        order_at(session, first[session], target);
        order_at(session, second[session], target + SPACING);
      end

      // Aim the commit's data handshake at the fourth beat, two cycles before the last
      env.wait_until(target - 2 - lag);
      env.commit(commit_cycle);
      lag += int'(commit_cycle - (target - 2));
      if (lag < 0) lag = 0;

      for (int session = 0; session < env.num_sessions; session++) begin
        if (!every && session != only) continue;
        judge(session, first[session], commit_cycle, epoch, tight_before, tight_after, offset);
        hits[int'(offset)]++;
        if (offset == 2) fourth[session]++;
        judge(session, second[session], commit_cycle, epoch, tight_before, tight_after, offset);
        hits[int'(offset)]++;
      end
      where = every ? "every session" : $sformatf("session %0d", only);
      step($sformatf("round %0d on %s: commit at %0d, records end at %0d and %0d", round, where,
                     commit_cycle, target, target + SPACING));
      tight_before = tight_after;
      env.wait_quiet(8);
    end
    foreach (hits[offset]) begin
      step($sformatf("%0d records ended %0d cycles after the commit", hits[offset], offset));
    end
    for (int session = 0; session < env.num_sessions; session++) begin
      expect_reached(fourth[session] >= 2, $sformatf("commits in the fourth beat on session %0d",
                                                     session));
    end
    expect_reached(hits.exists(8), "a record ending exactly at the boundary");
    env.finish_checks();
  endtask
endclass

// Duplicate client order IDs around acceptance, cancels and fills
class szp_test_duplicate_coid extends szp_test_timed;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    order_rec_t first;
    order_rec_t again;
    order_rec_t other[MAX_SESSIONS];
    szp_txn order;
    szp_txn txn;
    longint target;
    u64_t coid;
    venue_off();
    bring_up(8, 8);

    step("same COID in consecutive records of one session");
    for (int session = 0; session < env.num_sessions; session++) begin
      coid = 64'h0D00_0000 + u64_t'(session);
      first = new_with(session, coid, 1, 1, 0, 10);
      again = new_with(session, coid, 1, 1, 0, 10);
      target = env.cycle + 30;
      order_at(session, first, target);
      order_at(session, again, target + SPACING);
      decision_of(session, first, REASON_NONE, "first of a pair", order);
      decision_of(session, again, REASON_DUPLICATE_COID, "duplicate in the next record", txn);
      env.wait_quiet(4);
    end

    step("same COID on every session in consecutive slots");
    coid = 64'h0E00_0000;
    target = env.cycle + 40;
    for (int session = 0; session < env.num_sessions; session++) begin
      other[session] = new_with(session, coid, 2, 2, 1, 5);
      order_at(session, other[session], target);
    end
    for (int session = 0; session < env.num_sessions; session++) begin
      decision_of(session, other[session], REASON_NONE, "COID of another session", txn);
    end
    env.wait_quiet(4);

    step("duplicate across a cancel, before and after the venue's answer");
    for (int session = 0; session < env.num_sessions; session++) begin
      coid = 64'h0F00_0000 + u64_t'(session);
      expect_order(session, new_with(session, coid, 3, 3, 0, 20), REASON_NONE, "order", order);
      report(session, EXEC_ACK, order);
      expect_order(session, cancel_of(session, order), REASON_NONE, "cancel", txn);
      expect_order(session, new_with(session, coid, 3, 3, 0, 20), REASON_DUPLICATE_COID,
                   "duplicate while the cancel is pending", txn);
      report(session, EXEC_CANCELLED, order);
      expect_order(session, new_with(session, coid, 3, 3, 0, 20), REASON_NONE,
                   "COID free after the venue's cancel", txn);
    end

    step("duplicate in the slot of the report that ends the first order");
    for (int session = 0; session < env.num_sessions; session++) begin
      for (int offset = -1; offset <= 1; offset++) begin
        coid = 64'h1000_0000 + u64_t'(16 * session + offset + 1);
        expect_order(session, new_with(session, coid, 4, 4, 1, 30), REASON_NONE, "order", order);
        again = new_with(session, coid, 4, 4, 1, 30);
        target = env.cycle + 40;
        env.send_report(session, env.report_for(session, EXEC_CANCELLED, order), 0,
                        target + offset * env.num_sessions);
        order_at(session, again, target);
        decision_of(session, again, offset <= 0 ? REASON_NONE : REASON_DUPLICATE_COID,
                    $sformatf("new order %0d slots after the ending report", -offset), txn);
        env.wait_quiet(4);
        if (offset <= 0) begin
          report(session, EXEC_FILL, txn, 30, 1000);
        end else begin
          expect_order(session, new_with(session, coid, 4, 4, 1, 30), REASON_NONE, "after the end",
                       txn);
          report(session, EXEC_FILL, txn, 30, 1000);
        end
      end
    end
    env.finish_checks();
  endtask
endclass

// Every handle live, then the order table and the account-instrument table at their limits
class szp_test_table_capacity extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    int pairs = env.num_handles - env.model.position_reserve;
    int accounts;
    int instruments;
    int shared_session;
    u64_t shared_seq;
    int alone_session;
    u64_t alone_seq;
    bit positions_full;
    szp_txn shared;
    szp_txn alone;
    szp_txn txn;
    longint start;
    u64_t coid;
    void'($value$plusargs("pairs=%d", pairs));
    positions_full = pairs == env.num_handles - env.model.position_reserve;
    accounts = pairs < 256 ? 16 : 256;
    if (accounts > env.num_accounts) accounts = env.num_accounts;
    instruments = (pairs + accounts - 1) / accounts + 1;
    venue_off();
    env.board.invariant_period = 4096;
    env.reset_block();
    env.setup_basic(accounts, instruments);

    step($sformatf("%0d new orders on %0d distinct pairs, %0d accounts by %0d instruments",
                   env.num_handles, pairs, accounts, instruments));
    start = env.cycle;
    for (int index = 0; index < env.num_handles; index++) begin
      int session = index % env.num_sessions;
      int pair = index < pairs ? index : index % pairs;
      order_rec_t rec = env.clients[session].new_order(
          pair % accounts, env.instrument_id(pair / accounts), 0, 1, 100, coid);
      env.clients[session].send(rec);
      if (index == env.num_handles - 1) begin
        shared_session = session;
        shared_seq = rec.seq_num;
      end
      if (index == pairs - 1) begin
        alone_session = session;
        alone_seq = rec.seq_num;
      end
      while (env.order_drivers[session].queue.size() > 2) env.wait_cycles(1);
      if (index % 8192 == 8191) step($sformatf("%0d orders sent", index + 1));
    end
    env.wait_quiet();
    step($sformatf("%0d live orders after %0d cycles, %0d positions entries",
                   env.model.live_count, env.cycle - start, env.model.entries.num()));
    expect_reached(env.board.reason_seen.num() == 1 && env.board.reason_seen.exists(0),
                   "every order of the fill accepted");
    expect_reached(env.model.live_count == env.num_handles, "every handle live");

    step("order table full");
    new_order(0, 0, env.instrument_id(0), 0, 1, 100, REASON_CAPACITY_ORDERS, "on an open pair", txn);
    new_order(0, 1, env.instrument_id(instruments - 1), 0, 1, 100, REASON_CAPACITY_ORDERS,
              "on a new pair", txn);

    step("a venue cancel frees a handle on a shared pair");
    env.wait_decision(shared_session, shared_seq, shared);
    report(shared_session, EXEC_CANCELLED, shared);
    if (positions_full) begin
      new_order(0, accounts - 1, env.instrument_id(instruments - 1), 0, 1, 100,
                REASON_CAPACITY_POSITIONS, "new pair with every usable entry taken", txn);
    end
    new_order(0, 2, env.instrument_id(0), 0, 1, 100, REASON_NONE, "open pair reuses the handle", txn);
    if (txn != null) begin
      order_rec_t out = txn.out_image;
      order_rec_t was = shared.out_image;
      if (out.handle != was.handle || out.generation != was.generation + 8'd1) begin
        szp_tb_log::error($sformatf("reused handle %0d generation %0d, expected %0d generation %0d",
                                    out.handle, out.generation, was.handle, was.generation + 8'd1));
      end
    end

    step("a venue cancel frees a pair of its own");
    env.wait_decision(alone_session, alone_seq, alone);
    report(alone_session, EXEC_CANCELLED, alone);
    new_order(0, accounts - 1, env.instrument_id(instruments - 1), 1, 1, 100, REASON_NONE,
              "new pair after the entry is freed", txn);
    new_order(0, 3, env.instrument_id(0), 0, 1, 100, REASON_CAPACITY_ORDERS, "table full again",
              txn);
    step($sformatf("capacity run done after %0d cycles", env.cycle - start));
    env.finish_checks();
  endtask
endclass
