// Scoreboard around the reference model

`include "szp_tb_audit_monitor.svh"

// One record's counter words, kept for an account whose counters race a clear
class szp_tb_count_event;
  longint slot;
  bit exec;
  int words[$];
endclass

class szp_tb_scoreboard;
  szp_gate_model model;
  int num_sessions;

  // Records by serialization order, and orders awaiting a decision
  szp_txn serial[$];
  szp_txn waiting[MAX_SESSIONS][$];
  longint last_out[MAX_SESSIONS];

  // Completion cycle of the last record decided on each port, for the arrival order
  longint last_decided[MAX_SESSIONS][2];
  int out_of_order;

  // Latency of every decision
  longint latency_min;
  longint latency_max;
  int latency_count;
  int stalled_count;
  longint stalled_max;

  // Counters
  int orders_done;
  int reports_done;
  int references_done;
  int references_dropped;
  int invariant_period;
  int since_invariant;
  int free_outcomes;
  int capacity_rejects;
  longint last_progress;
  int reason_seen[int];
  bit trace;

  // Per-account counter words
  localparam int COUNTER_WORDS = 16;
  localparam int COUNT_DECIDED = 0;
  localparam int COUNT_ACCEPTED = 1;
  localparam int COUNT_REJECT_FRAMING = 2;
  localparam int COUNT_REJECT_ACCOUNT = 3;
  localparam int COUNT_REJECT_RATE = 4;
  localparam int COUNT_REJECT_KILLED = 5;
  localparam int COUNT_REJECT_ORDER = 6;
  localparam int COUNT_REJECT_STATIC = 7;
  localparam int COUNT_REJECT_EXPOSURE = 8;
  localparam int COUNT_REJECT_CAPACITY = 9;
  localparam int COUNT_REPORTS = 10;
  localparam int COUNT_FILLS = 11;
  localparam int COUNT_FLAGGED = 12;

  // Cycles a record waits at least past its slot
  int hold;

  // A gate cancel record is assumed to be written to the audit FIFO within this many cycles of
  // its L, because the specification gives no cycle for the write. A record later than that is
  // reported when it cannot be placed any more.
  localparam longint AUDIT_WRITE_MARGIN = 32;

  // Gate cancels seen on m_ord that wait for the slot of their audit record
  szp_gate_cancel_txn unplaced[MAX_SESSIONS][$];
  longint last_gate_slot[MAX_SESSIONS];
  longint applied_key;
  int gate_cancels_placed;

  // Slots that carried an order record, by session
  bit order_slots[MAX_SESSIONS][longint];

  // Per-account counters as the model decided, by account and word
  int unsigned account_counts[int][COUNTER_WORDS];

  // Counter updates of watched accounts in serialization order
  bit counter_watch[int];
  szp_tb_count_event counter_events[int][$];

  // Audit stream check
  szp_tb_audit_monitor audit;

  // Cycles of s_exe beats taken once a kill was written, for the hold of s_exe
  longint exec_beats[MAX_SESSIONS][$];

  // Cycles in which the audit FIFO can hold its high water of records of slots
  bit audit_full[longint];

  function new(szp_gate_model model, int num_sessions);
    this.model = model;
    this.num_sessions = num_sessions;
    invariant_period = 64;
    trace = $test$plusargs("trace");
    latency_min = -1;
    latency_max = -1;
    reset();
  endfunction

  function void reset();
    check_exec_beats();
    serial.delete();
    audit_full.delete();
    account_counts.delete();
    counter_events.delete();
    references_dropped = 0;
    if (audit != null) audit.reset();
    for (int session = 0; session < MAX_SESSIONS; session++) begin
      waiting[session].delete();
      last_out[session] = -1000;
      last_decided[session][0] = -1000;
      last_decided[session][1] = -1000;
      unplaced[session].delete();
      order_slots[session].delete();
      last_gate_slot[session] = -1;
      exec_beats[session].delete();
    end
    applied_key = -1;
    model.reset();
  endfunction

  function void exec_beat(int session, longint cycle);
    if (model.kill.armed()) exec_beats[session].push_back(cycle);
  endfunction

  // No s_exe beat is taken in a cycle in which four or more gate cancels sent again of the
  // session wait for a slot. The waits are lower bounds where a slot is not seen.
  function void check_exec_beats();
    int checked = 0;
    int errors = 0;
    longint held_cycles = 0;
    for (int session = 0; session < num_sessions; session++) begin
      longint starts[$];
      longint ends[$];
      int change[longint];
      longint cycle;
      longint previous;
      int count = 0;
      int next_beat = 0;
      model.kill.resend_waits(session, starts, ends);
      foreach (starts[k]) begin
        if (ends[k] < starts[k]) continue;
        change[starts[k]] = change.exists(starts[k]) ? change[starts[k]] + 1 : 1;
        change[ends[k] + 1] = change.exists(ends[k] + 1) ? change[ends[k] + 1] - 1 : -1;
      end
      checked += exec_beats[session].size();

      // Walk the count changes in cycle order and test the beats of each stretch
      if (change.first(cycle)) begin
        previous = cycle;
        do begin
          if (count >= szp_kill_model::RESEND_EXEC_HOLD) begin
            held_cycles += cycle - previous;
            while (next_beat < exec_beats[session].size() &&
                   exec_beats[session][next_beat] < cycle) begin
              if (exec_beats[session][next_beat] >= previous) begin
                errors++;
                if (errors <= 5) begin
                  szp_tb_log::error($sformatf(
                                    "s_exe[%0d] took a beat at cycle %0d while %0d gate cancels sent again waited for a slot",
                                    session, exec_beats[session][next_beat], count));
                end
              end
              next_beat++;
            end
          end
          count += change[cycle];
          previous = cycle;
        end while (change.next(cycle));
      end
      exec_beats[session].delete();
    end
    if (checked > 0 || held_cycles > 0) begin
      $display("s_exe hold: %0d beats checked, %0d cycles with four or more gate cancels sent again waiting, %0d beats in them",
               checked, held_cycles, errors);
    end
  endfunction

  function bit busy();
    if (serial.size() != 0) return 1;
    for (int session = 0; session < MAX_SESSIONS; session++) begin
      if (waiting[session].size() != 0 || unplaced[session].size() != 0) return 1;
      if (audit != null && audit.gate_unplaced[session].size() != 0) return 1;
    end
    return 0;
  endfunction

  function int pending_orders();
    int count = 0;
    for (int session = 0; session < MAX_SESSIONS; session++) count += waiting[session].size();
    return count;
  endfunction

  // Take a completed input record
  function void input_record(szp_txn txn);
    last_progress = txn.done_cycle;
    if (txn.kind == KIND_REF) begin
      take_reference(txn);
      return;
    end
    txn.frame_reason = model.frame(txn);
    txn.epoch = model.epoch_at(txn.done_cycle);
    txn.slot = model.slot_of(txn.done_cycle, txn.session);
    if (audit != null) audit.note_input(txn);
    if (txn.kind == KIND_ORDER) begin
      waiting[txn.session].push_back(txn);
      order_slots[txn.session][txn.slot] = 1;
    end
    insert_serial(txn);
  endfunction

  // A gate cancel from m_ord waits for its audit record before it takes its place
  function void insert_serial(szp_txn txn);
    szp_gate_cancel_txn gate_cancel;
    longint key;
    int position = serial.size();
    if ($cast(gate_cancel, txn) && !gate_cancel.placed) begin
      unplaced[txn.session].push_back(gate_cancel);
      return;
    end
    key = serial_key(txn);
    while (position > 0 && serial_key(serial[position-1]) > key) position--;
    serial.insert(position, txn);
  endfunction

  static function longint serial_key(szp_txn txn);
    return txn.slot * 2 + (txn.kind == KIND_EXEC ? 0 : 1);
  endfunction

  function void take_reference(szp_txn txn);
    ref_rec_t update = txn.reference();
    bit keep_ok = 1;
    references_done++;
    foreach (txn.keeps[beat]) if (beat < REF_BEATS && txn.keeps[beat] != 8'hFF) keep_ok = 0;
    if (txn.long_record || txn.beats.size() != REF_BEATS || !keep_ok ||
        update.msg_type != TYPE_REFERENCE || update.instrument_index >= model.num_instruments) begin
      references_dropped++;
      return;
    end
    model.references.record(update.instrument_index, update.flags[REF_FLAG_CLEAR], update.price,
                            txn.done_cycle);
  endfunction

  // Match a decision to the oldest record of its session with the same content
  function szp_txn decision(int session, bit reject_port, logic [RECORD_W-1:0] image, longint first,
                            longint last);
    int index = -1;
    szp_txn txn;
    longint latency;
    last_progress = last;
    foreach (waiting[session][position]) begin
      if (same_record(waiting[session][position], image, reject_port)) begin
        index = position;
        break;
      end
    end
    if (index < 0) begin
      order_rec_t out = image;
      szp_tb_log::error($sformatf(
                        "session %0d: %s decision type=%02h coid=%0d seq=%0d reason=%0d at cycle %0d matches no record",
                        session,
                        reject_port ? "reject" : "forwarded",
                        out.msg_type,
                        out.coid,
                        out.seq_num,
                        out.reason,
                        first
                        ));
      return null;
    end
    txn = waiting[session][index];
    waiting[session].delete(index);

    // Decisions of one session leave each port in the order their records arrived
    if (txn.done_cycle < last_decided[session][reject_port]) begin
      out_of_order++;
      szp_tb_log::error($sformatf("%s: decided on %s after a record that completed at %0d",
                                  txn.describe(), reject_port ? "m_rsp" : "m_ord",
                                  last_decided[session][reject_port]));
    end
    last_decided[session][reject_port] = txn.done_cycle;
    txn.decided = 1;
    txn.on_reject_port = reject_port;
    txn.out_image = image;
    txn.out_first_cycle = first;
    txn.out_last_cycle = last;
    txn.obstructed = index > 0 || last_out[session] >= txn.done_cycle + LATENCY;
    if (last > last_out[session]) last_out[session] = last;
    latency = first - txn.done_cycle;
    if (!txn.obstructed) begin
      if (latency_count == 0 || latency < latency_min) latency_min = latency;
      if (latency_count == 0 || latency > latency_max) latency_max = latency;
      latency_count++;
      if (latency != LATENCY) begin
        szp_tb_log::error($sformatf("%s: decision after %0d cycles", txn.describe(), latency));
      end
    end else begin
      stalled_count++;
      if (latency > stalled_max) stalled_max = latency;
      if (latency < LATENCY) begin
        szp_tb_log::error($sformatf("%s: decision after %0d cycles", txn.describe(), latency));
      end
    end
    return txn;
  endfunction

  // The gate changes only the fields it fills
  static function bit same_record(szp_txn txn, logic [RECORD_W-1:0] image, bit reject_port);
    order_rec_t in = txn.image;
    order_rec_t out = image;
    logic [7:0] expected_type = in.msg_type;
    if (reject_port) begin
      expected_type = in.msg_type inside {TYPE_NEW, TYPE_CANCEL, TYPE_REPLACE} ?
          (TYPE_REJECT | in.msg_type) : TYPE_REJECT;
    end
    return out.msg_type == expected_type && out.session == in.session && out.side == in.side &&
        out.tif == in.tif && out.seq_num == in.seq_num && out.coid == in.coid &&
        out.price == in.price && out.quantity == in.quantity && out.account == in.account &&
        out.instrument == in.instrument && out.reserved == in.reserved;
  endfunction

  // Apply every record whose turn has come
  function void step(longint cycle);
    szp_gate_cancel_txn gate_cancel;
    if (audit != null) begin
      audit.absorb(cycle);
      place_gate_cancels(cycle);
    end
    if (cycle % 16384 == 0) forget_order_slots(cycle - 65536);
    if (model.kill.armed()) model.kill.settle(cycle, serial);
    while (serial.size() > 0) begin
      szp_txn head = serial[0];
      if (head.slot + hold > cycle) break;
      if (head.kind == KIND_ORDER && !head.decided) break;
      if (!gate_cancels_known(head.slot)) break;
      if (head.kind == KIND_EXEC && !fill_outcome_known(head)) break;
      if (model.kill.armed()) model.kill.settle(cycle, serial);
      void'(serial.pop_front());
      applied_key = serial_key(head);
      if (head.kind == KIND_ORDER) process_order(head);
      else if ($cast(gate_cancel, head)) apply_gate_cancel(gate_cancel);
      else process_report(head);
      head.processed = 1;
      if (++since_invariant >= invariant_period) begin
        since_invariant = 0;
        model.check_invariants($sformatf("cycle %0d", cycle));
      end
    end
  endfunction

  // Whether every gate cancel of an earlier slot is in the serialization order. Its audit record
  // must have been taken off m_aud, so a stalled m_aud holds the scoreboard back.
  function bit gate_cancels_known(longint slot);
    if (!model.kill.armed() || audit == null) return 1;
    for (int session = 0; session < num_sessions; session++) begin
      if (audit.gate_unplaced[session].size() != 0 && audit_slot(
              audit.gate_unplaced[session][0]
          ) < slot) begin
        return 0;
      end
    end
    if (audit.passed(slot)) return 1;
    if (audit.last_empty >= slot + LEDGER_STAGE + AUDIT_WRITE_MARGIN) return 1;
    for (int session = 0; session < num_sessions; session++) begin
      if (unplaced[session].size() != 0) return 0;
    end
    return !model.kill.cancels_possible();
  endfunction

  // A fill that may find the positions table full or take a new entry waits until the audit
  // stream shows whether its report was flagged, and the model then follows the design. A
  // flagged record is assumed to reach m_aud within the margin above when the sink is ready.
  function bit fill_outcome_known(szp_txn txn);
    audit_rec_t rec;
    model.fill_full_seen = -1;
    if (audit == null || !model.fill_full_free(txn)) return 1;
    if (audit.flagged_record(txn.slot, rec)) begin
      model.fill_full_seen = int'(rec.anomaly[ANOMALY_POSITION_FULL]);
    end else if (audit.passed(txn.slot) ||
                 audit.last_empty >= txn.slot + LEDGER_STAGE + AUDIT_WRITE_MARGIN) begin
      model.fill_full_seen = 0;
    end else begin
      return 0;
    end
    free_outcomes++;
    return 1;
  endfunction

  function longint audit_slot(audit_rec_t rec);
    return szp_tb_audit_monitor::full_cycle(rec.slot, audit.horizon);
  endfunction

  // Pair the gate cancels of each session on m_ord with their audit records, in order, and put
  // each in the slot its record names. The specification leaves that slot free within its rules,
  // so the design's choice is taken here only after these checks and those of the audit monitor
  // and the kill model: a slot of the session that carried no order record, in slot order, L
  // before the first beat on m_ord, after the sweep started and before the deadline.
  function void place_gate_cancels(longint cycle);
    for (int session = 0; session < num_sessions; session++) begin
      while (unplaced[session].size() > 0 && audit.gate_unplaced[session].size() > 0) begin
        szp_gate_cancel_txn txn = unplaced[session].pop_front();
        audit_rec_t rec = audit.gate_unplaced[session].pop_front();
        longint slot = audit_slot(rec);
        order_rec_t out = txn.order();
        txn.slot = slot;
        txn.done_cycle = slot - 1;
        txn.placed = 1;
        gate_cancels_placed++;
        if (rec.handle != out.handle || rec.generation != out.generation) begin
          szp_tb_log::error($sformatf(
                            "session %0d: gate cancel for handle %0d generation %0d at cycle %0d pairs with the audit record %0d of handle %0d generation %0d",
                            session,
                            out.handle,
                            out.generation,
                            txn.first_beat,
                            rec.audit_sequence,
                            rec.handle,
                            rec.generation
                            ));
        end
        if (order_slots[session].exists(slot)) begin
          szp_tb_log::error($sformatf(
                            "session %0d: gate cancel for handle %0d in slot %0d, which carries an order record",
                            session,
                            out.handle,
                            slot
                            ));
        end
        if (slot <= last_gate_slot[session]) begin
          szp_tb_log::error($sformatf(
                            "session %0d: gate cancel for handle %0d in slot %0d after one in slot %0d",
                            session,
                            out.handle,
                            slot,
                            last_gate_slot[session]
                            ));
        end
        if (serial_key(txn) < applied_key) begin
          szp_tb_log::error($sformatf(
                            "session %0d: audit record of the gate cancel for handle %0d in slot %0d arrived at cycle %0d, after later records were applied",
                            session,
                            out.handle,
                            slot,
                            cycle
                            ));
        end
        last_gate_slot[session] = slot;
        insert_serial(txn);
      end
    end
  endfunction

  function void forget_order_slots(longint oldest);
    for (int session = 0; session < num_sessions; session++) begin
      longint slot;
      while (order_slots[session].first(slot) && slot < oldest) order_slots[session].delete(slot);
    end
  endfunction

  function void apply_gate_cancel(szp_gate_cancel_txn txn);
    order_rec_t fields = model.kill.apply(txn);
    if (audit != null) audit.expect_gate_cancel(txn, fields, txn.first_beat);
  endfunction

  function void process_report(szp_txn txn);
    szp_exec_result result;
    exec_rec_t report = txn.exec();
    if (model.kill.armed() && txn.frame_reason == REASON_NONE && model.orders.exists(
            report.handle
        )) begin
      szp_model_order order = model.orders[report.handle];
      if (order.generation == int'(report.generation))
        model.kill.note_race(order, report.msg_type, 0);
    end
    result = model.apply_exec(txn);
    reports_done++;
    count_report(txn, result.anomaly);
    if (audit != null) audit.expect_report(txn, result.anomaly, model.epoch_at(txn.slot + 10));
    if (trace) $display("report: %s -> anomaly %02h", txn.describe(), result.anomaly);
  endfunction

  function void process_order(szp_txn txn);
    order_rec_t in = txn.image;
    order_rec_t out = txn.out_image;
    order_rec_t expected;
    szp_model_order target;
    int reasons[$];
    int observed;
    int applied;
    bit allowed = 0;
    bit is_new = in.msg_type == TYPE_NEW;
    orders_done++;
    model.decide(txn, reasons);
    observed = txn.on_reject_port ? int'(out.reason) : REASON_NONE;
    reason_seen[observed]++;
    if (trace)
      $display(
          "decision: %s -> reason %0d handle %0d generation %0d epoch %0d",
          txn.describe(),
          observed,
          out.handle,
          out.generation,
          out.epoch
      );
    if (reasons.size() > 1) free_outcomes++;
    foreach (reasons[k]) if (reasons[k] == observed) allowed = 1;
    if (txn.on_reject_port && observed == REASON_NONE) allowed = 0;
    applied = observed;
    if (!allowed) begin
      string options = "";
      foreach (reasons[k]) options = {options, $sformatf(" %0d", reasons[k])};
      szp_tb_log::error($sformatf(
                        "%s: reason %0d, model expects%s", txn.describe(), observed, options));
      if (!applicable(txn, observed)) applied = reasons[0];
    end
    if (observed inside {REASON_CAPACITY_ORDERS, REASON_CAPACITY_COID, REASON_CAPACITY_POSITIONS}) begin
      capacity_rejects++;
    end

    // Expected content of the decision
    target = txn.frame_reason == REASON_NONE ? model.live_order(txn.session, in.coid) : null;
    expected = in;
    expected.epoch = txn.epoch[EPOCH_FIELD_W-1:0];
    expected.flags = '0;
    if (!txn.on_reject_port) begin
      expected.reason = REASON_NONE;
      if (is_new) begin
        expected.handle = HANDLE_W'(model.next_handle(txn.slot));
        expected.generation = GEN_W'(model.next_generation(model.next_handle(txn.slot)));
      end else if (target != null) begin
        expected.handle = HANDLE_W'(target.handle);
        expected.generation = GEN_W'(target.generation);
      end
    end else begin
      expected.msg_type = in.msg_type inside {TYPE_NEW, TYPE_CANCEL, TYPE_REPLACE} ?
          (TYPE_REJECT | in.msg_type) : TYPE_REJECT;
      expected.reason = out.reason;
      expected.handle = '0;
      expected.generation = '0;
      if (!is_new && target != null && in.msg_type inside {TYPE_CANCEL, TYPE_REPLACE}) begin
        expected.handle = HANDLE_W'(target.handle);
        expected.generation = GEN_W'(target.generation);
      end

      // Before the order is matched the specification leaves the handle open
      if (observed < REASON_UNKNOWN_ORDER && out.handle == 0 && out.generation == 0) begin
        expected.handle = '0;
        expected.generation = '0;
      end
    end
    if (out !== expected) begin
      szp_tb_log::error(
          $sformatf("%s: decision fields differ: %s", txn.describe(), field_diff(expected, out)));
    end
    if (audit != null) audit.expect_decision(txn, expected, txn.on_reject_port);
    if (model.kill.armed() && !is_new) model.kill.note_race(target, in.msg_type, 1);
    count_order(in.account, applied, txn.slot);
    void'(model.apply_order(txn, applied));
  endfunction

  function void count_order(int account, int reason, longint slot);
    int word;
    if (account >= model.num_accounts) return;
    if (!account_counts.exists(account)) account_counts[account] = '{default: 0};
    account_counts[account][COUNT_DECIDED]++;
    if (reason == REASON_NONE) word = COUNT_ACCEPTED;
    else if (reason <= REASON_BAD_FIELD) word = COUNT_REJECT_FRAMING;
    else if (reason == REASON_UNKNOWN_ACCOUNT) word = COUNT_REJECT_ACCOUNT;
    else if (reason inside {REASON_SESSION_MSG_RATE, REASON_ACCOUNT_MSG_RATE,
                            REASON_SESSION_ORDER_RATE, REASON_ACCOUNT_ORDER_RATE})
      word = COUNT_REJECT_RATE;
    else if (reason == REASON_KILLED) word = COUNT_REJECT_KILLED;
    else if (reason <= REASON_QTY_BELOW_FILLED) word = COUNT_REJECT_ORDER;
    else if (reason <= REASON_MAX_NOTIONAL) word = COUNT_REJECT_STATIC;
    else if (reason <= REASON_POSITION_SHORT_LIMIT) word = COUNT_REJECT_EXPOSURE;
    else word = COUNT_REJECT_CAPACITY;
    account_counts[account][word]++;
    if (counter_watch.exists(account)) begin
      int words[$];
      words.push_back(COUNT_DECIDED);
      words.push_back(word);
      note_counts(account, slot, 0, words);
    end
  endfunction

  function void note_counts(int account, longint slot, bit exec, int words[$]);
    szp_tb_count_event item = new();
    item.slot  = slot;
    item.exec  = exec;
    item.words = words;
    counter_events[account].push_back(item);
  endfunction

  function void count_report(szp_txn txn, logic [ANOMALY_W-1:0] anomaly);
    exec_rec_t report = txn.exec();
    int account = int'(report.account);
    int words[$];
    if (account >= model.num_accounts) return;
    if (!account_counts.exists(account)) account_counts[account] = '{default: 0};
    words.push_back(COUNT_REPORTS);
    if (txn.frame_reason == REASON_NONE && report.msg_type inside {EXEC_PARTIAL_FILL, EXEC_FILL})
      words.push_back(COUNT_FILLS);
    if (anomaly != 0) words.push_back(COUNT_FLAGGED);
    foreach (words[k]) account_counts[account][words[k]]++;
    if (counter_watch.exists(account)) note_counts(account, txn.slot, 1, words);
  endfunction

  // Whether the model can follow a decision the design took
  function bit applicable(szp_txn txn, int reason);
    order_rec_t in = txn.image;
    szp_model_order target;
    if (reason != REASON_NONE) return 1;
    if (txn.frame_reason != REASON_NONE) return 0;
    if (in.msg_type == TYPE_NEW)
      return model.next_handle(txn.slot) >= 0 && model.live_order(txn.session, in.coid) == null;
    target = model.live_order(txn.session, in.coid);
    return target != null && (in.msg_type == TYPE_CANCEL || !target.replace_pending);
  endfunction

  static function string field_diff(order_rec_t expected, order_rec_t out);
    string text = "";
    if (expected.msg_type != out.msg_type)
      text = {text, $sformatf(" type %02h/%02h", expected.msg_type, out.msg_type)};
    if (expected.reason != out.reason)
      text = {text, $sformatf(" reason %0d/%0d", expected.reason, out.reason)};
    if (expected.handle != out.handle)
      text = {text, $sformatf(" handle %0d/%0d", expected.handle, out.handle)};
    if (expected.generation != out.generation) begin
      text = {text, $sformatf(" generation %0d/%0d", expected.generation, out.generation)};
    end
    if (expected.flags != out.flags)
      text = {text, $sformatf(" flags %02h/%02h", expected.flags, out.flags)};
    if (expected.epoch != out.epoch)
      text = {text, $sformatf(" epoch %0d/%0d", expected.epoch, out.epoch)};
    if (text == "") text = " other fields";
    return {text, " (expected/seen)"};
  endfunction

  function void report_latency();
    $display("LATENCY min=%0d max=%0d", latency_min, latency_max);
    $display("decisions %0d at fixed latency, %0d behind a stalled sink (longest %0d cycles)",
             latency_count, stalled_count, stalled_max);
  endfunction
endclass
