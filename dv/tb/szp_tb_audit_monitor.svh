// Audit stream monitor and checker

class szp_tb_audit_beat;
  longint cycle;
  logic [AUDIT_BEAT_W-1:0] data;
  logic [AUDIT_BEAT_W/8-1:0] keep;
  logic last;
endclass

// A gate cancel as the model found it, waiting for its audit record
class szp_tb_audit_gate_cancel;
  audit_rec_t rec;
  longint first_beat;
endclass

class szp_tb_audit_monitor;
  localparam int AUDIT_HIGH_WATER = 80;

  // Beats accepted on m_aud
  szp_tb_audit_beat beats[$];
  longint drained;

  int num_sessions;
  longint ptp_base;
  audit_rec_t seen[$];
  audit_rec_t expected[$];
  longint commit_cycles[$];
  u64_t commit_epochs[$];
  longint next_sequence;
  longint last_commit_slot;
  int records_checked;
  int flagged_checked;
  int commits_checked;
  int gate_cancels_seen;
  int gate_cancels_checked;
  int mismatches;

  // Gate cancels by session, from the stream and from the model, paired in order
  audit_rec_t gate_seen[MAX_SESSIONS][$];
  szp_tb_audit_gate_cancel gate_expected[MAX_SESSIONS][$];

  // Gate cancel records that have not yet given their slot to a gate cancel seen on m_ord
  audit_rec_t gate_unplaced[MAX_SESSIONS][$];

  // Slot of the latest record taken off m_aud, and the last cycle in which m_aud was ready with
  // nothing to send
  longint horizon;
  longint last_empty;
  virtual szp_tb_misc_if misc;

  // Slot of the last record in stream order, and whether it was an order or gate cancel record
  longint last_slot;
  bit last_slot_closed;

  // A reset can cut records off only where the test allows it
  bit lost_at_reset_allowed;
  int lost_at_reset;

  // Ledger cycles of records that can still be written, for the FIFO estimate
  longint pending_ledger[$];
  longint written_bound;
  int commits_total;
  int high_water;
  int peak;

  function new(longint ptp_base, int num_sessions);
    this.ptp_base = ptp_base;
    this.num_sessions = num_sessions;
    high_water = AUDIT_HIGH_WATER;
    lost_at_reset_allowed = $test$plusargs("audit_lost_at_reset");
    reset();
  endfunction

  function void take_beat(longint cycle, logic [AUDIT_BEAT_W-1:0] data,
                          logic [AUDIT_BEAT_W/8-1:0] keep, logic last);
    szp_tb_audit_beat beat = new();
    beat.cycle = cycle;
    beat.data  = data;
    beat.keep  = keep;
    beat.last  = last;
    beats.push_back(beat);
    drained += keep[AUDIT_BEAT_W/8-1] ? 2 : 1;
  endfunction

  // Records still open at a reset were cut off by it
  function void reset();
    int open = expected.size() + seen.size() + commit_cycles.size();
    for (int session = 0; session < MAX_SESSIONS; session++) begin
      open += gate_seen[session].size() + gate_expected[session].size();
      gate_seen[session].delete();
      gate_expected[session].delete();
      gate_unplaced[session].delete();
    end
    if (open > 0 && lost_at_reset_allowed) begin
      lost_at_reset += open;
      $display("audit: %0d records open at the reset are not checked (+audit_lost_at_reset)", open);
    end else if (open > 0) begin
      error($sformatf(
            "audit stream has %0d records open at a reset, without +audit_lost_at_reset", open));
    end
    beats.delete();
    seen.delete();
    expected.delete();
    commit_cycles.delete();
    commit_epochs.delete();
    pending_ledger.delete();
    drained = 0;
    gate_cancels_seen = 0;
    written_bound = 0;
    commits_total = 0;
    next_sequence = 0;
    last_commit_slot = -1;
    last_slot = -1;
    last_slot_closed = 0;
    horizon = -1;
    last_empty = -1;
  endfunction

  function longint timestamp_of(longint cycle);
    return ptp_base + (cycle * 256) / 100;
  endfunction

  // Expected records in serialization order
  function void expect_decision(szp_txn txn, order_rec_t out, bit reject);
    audit_rec_t rec = '0;
    rec.timestamp = timestamp_of(txn.slot + LEDGER_STAGE);
    rec.epoch = out.epoch;
    rec.slot = txn.slot[31:0];
    rec.kind = reject ? AUDIT_REJECT : AUDIT_ACCEPT;
    rec.session = 8'(txn.session);
    rec.reason = out.reason;
    rec.seq_num = out.seq_num;
    rec.handle = out.handle;
    rec.generation = out.generation;
    rec.msg_type = out.msg_type;
    rec.coid = out.coid;
    rec.account = out.account;
    rec.side = out.side;
    rec.tif = out.tif;
    rec.flags = out.flags;
    rec.instrument = out.instrument;
    rec.price = out.price;
    rec.quantity = out.quantity;
    expected.push_back(rec);
  endfunction

  function void expect_report(szp_txn txn, logic [ANOMALY_W-1:0] anomaly, u64_t epoch);
    exec_rec_t  report = txn.exec();
    audit_rec_t rec = '0;
    if (anomaly == 0) begin
      drop_pending(txn.slot + LEDGER_STAGE);
      return;
    end
    rec.timestamp = timestamp_of(txn.slot + LEDGER_STAGE);
    rec.epoch = epoch[EPOCH_FIELD_W-1:0];
    rec.slot = txn.slot[31:0];
    rec.kind = AUDIT_EXEC_FLAGGED;
    rec.session = 8'(txn.session);
    rec.seq_num = report.seq_num;
    rec.handle = report.handle;
    rec.generation = report.generation;
    rec.msg_type = report.msg_type;
    rec.coid = report.coid;
    rec.account = report.account;
    rec.side = report.side;
    rec.anomaly = anomaly;
    rec.instrument = report.instrument;
    rec.price = report.last_price;
    rec.quantity = report.last_qty;
    expected.push_back(rec);
  endfunction

  // A gate cancel that left on m_ord, with the fields of the order state it was checked against
  function void expect_gate_cancel(szp_txn txn, order_rec_t fields, longint first_beat);
    szp_tb_audit_gate_cancel item = new();
    item.rec = '0;
    item.rec.epoch = fields.epoch;
    item.rec.kind = AUDIT_GATE_CANCEL;
    item.rec.session = 8'(txn.session);
    item.rec.reason = fields.reason;
    item.rec.seq_num = fields.seq_num;
    item.rec.handle = fields.handle;
    item.rec.generation = fields.generation;
    item.rec.msg_type = fields.msg_type;
    item.rec.coid = fields.coid;
    item.rec.account = fields.account;
    item.rec.side = fields.side;
    item.rec.tif = fields.tif;
    item.rec.flags = fields.flags;
    item.rec.instrument = fields.instrument;
    item.rec.price = fields.price;
    item.rec.quantity = fields.quantity;
    item.first_beat = first_beat;
    gate_expected[txn.session].push_back(item);
    match_gate_cancels(txn.session);
  endfunction

  function void expect_commit(longint cycle, u64_t epoch);
    commits_total++;
    commit_cycles.push_back(cycle);
    commit_epochs.push_back(epoch);
  endfunction

  // Count every input record as a possible FIFO write at its ledger stage
  function void note_input(szp_txn txn);
    pending_ledger.push_back(txn.slot + LEDGER_STAGE);
  endfunction

  // Take back the write of a report that raised no flag
  function void drop_pending(longint ledger);
    foreach (pending_ledger[index]) begin
      if (pending_ledger[index] == ledger) begin
        pending_ledger.delete(index);
        return;
      end
    end
    written_bound--;
  endfunction

  // Upper bound on the records held at the end of this cycle, given a bound on the gate cancel
  // records written so far
  function int occupancy_bound(longint cycle, int gate_written = 0);
    int occupancy;
    for (int index = pending_ledger.size() - 1; index >= 0; index--) begin
      if (pending_ledger[index] <= cycle + 2) begin
        written_bound++;
        pending_ledger.delete(index);
      end
    end
    if (gate_written < gate_cancels_seen) gate_written = gate_cancels_seen;
    occupancy = int'(written_bound + commits_total + gate_written - drained);
    if (occupancy > peak) peak = occupancy;
    return occupancy;
  endfunction

  // Split beats into records and note how far the stream has come
  function void absorb(longint cycle);
    if (misc != null && misc.audit_tready && !misc.audit_tvalid) last_empty = cycle;
    while (beats.size() > 0) begin
      szp_tb_audit_beat beat = beats.pop_front();
      check_beat(beat);
      take_record(audit_rec_t'(beat.data[AUDIT_RECORD_W-1:0]), beat.cycle);
      if (beat.keep[AUDIT_BEAT_W/8-1])
        take_record(audit_rec_t'(beat.data[AUDIT_BEAT_W-1-:AUDIT_RECORD_W]), beat.cycle);
    end
  endfunction

  function void take_record(audit_rec_t rec, longint cycle);
    seen.push_back(rec);
    if (rec.kind == AUDIT_COMMIT) return;
    horizon = full_cycle(rec.slot, cycle);
    if (rec.kind == AUDIT_GATE_CANCEL && int'(rec.session) < num_sessions)
      gate_unplaced[rec.session].push_back(rec);
  endfunction

  // Flagged report record of a slot among those taken and not yet compared
  function bit flagged_record(longint slot, output audit_rec_t rec);
    foreach (seen[k]) begin
      if (seen[k].kind == AUDIT_EXEC_FLAGGED && seen[k].slot == slot[31:0]) begin
        rec = seen[k];
        return 1;
      end
    end
    return 0;
  endfunction

  // Every gate cancel of a slot before this one has its record taken
  function bit passed(longint slot);
    return horizon >= slot;
  endfunction

  // Whole cycle number of a 32-bit slot field, taken no later than a cycle
  static function longint full_cycle(logic [31:0] slot, longint cycle);
    longint value = (cycle & ~longint'(32'hFFFF_FFFF)) | longint'(slot);
    if (value > cycle) value -= longint'(1) << 32;
    return value;
  endfunction

  // Compare records with the expected ones
  function void step(longint cycle);
    absorb(cycle);
    while (seen.size() > 0) begin
      audit_rec_t rec = seen[0];
      if (rec.kind inside {AUDIT_ACCEPT, AUDIT_REJECT, AUDIT_EXEC_FLAGGED} && expected.size() == 0)
        break;
      void'(seen.pop_front());
      check_sequence(rec);
      if (rec.kind != AUDIT_COMMIT) check_slot_order(rec);
      case (rec.kind)
        AUDIT_COMMIT: check_commit(rec);
        AUDIT_GATE_CANCEL: take_gate_cancel(rec);
        AUDIT_ACCEPT, AUDIT_REJECT, AUDIT_EXEC_FLAGGED: check_record(rec, expected.pop_front());
        default: error($sformatf("audit record %0d has kind %0d", rec.audit_sequence, rec.kind));
      endcase
    end
  endfunction

  function void check_beat(szp_tb_audit_beat beat);
    logic [AUDIT_BEAT_W/16-1:0] upper_keep = beat.keep[AUDIT_BEAT_W/8-1-:AUDIT_BEAT_W/16];
    if (beat.keep[AUDIT_BEAT_W/16-1:0] != '1 || !(upper_keep inside {'0, '1}) || !beat.last) begin
      error($sformatf(
            "m_aud beat at cycle %0d has tkeep %032h tlast %0b", beat.cycle, beat.keep, beat.last));
    end
    if (upper_keep == '0 && beat.data[AUDIT_BEAT_W-1-:AUDIT_RECORD_W] != '0) begin
      error($sformatf("m_aud beat at cycle %0d carries data in an empty record 1", beat.cycle));
    end
  endfunction

  function void check_sequence(audit_rec_t rec);
    if (rec.audit_sequence != next_sequence[31:0]) begin
      error($sformatf("audit_sequence %0d where %0d was due", rec.audit_sequence, next_sequence));
    end
    next_sequence = longint'(rec.audit_sequence) + 1;
  endfunction

  // Slots follow in order, and a slot yields a flagged report ahead of at most one order record
  function void check_slot_order(audit_rec_t rec);
    longint slot = longint'(rec.slot);
    bit closes = rec.kind != AUDIT_EXEC_FLAGGED;
    if (slot < last_slot || (slot == last_slot && (last_slot_closed || !closes))) begin
      error($sformatf(
            "audit record %0d (kind %0d) of slot %0d follows a record of slot %0d",
            rec.audit_sequence,
            rec.kind,
            slot,
            last_slot
            ));
    end
    last_slot = slot;
    last_slot_closed = closes;
  endfunction

  // A gate cancel takes a slot of its own session, and its record is stamped at that slot's L
  function void take_gate_cancel(audit_rec_t rec);
    int session = int'(rec.session);
    gate_cancels_seen++;
    if (session >= num_sessions) begin
      error($sformatf(
            "audit record %0d is a gate cancel of session %0d", rec.audit_sequence, session));
      return;
    end
    if (longint'(rec.slot) % num_sessions != session) begin
      error($sformatf(
            "audit record %0d is a gate cancel of session %0d in slot %0d",
            rec.audit_sequence,
            session,
            rec.slot
            ));
    end
    gate_seen[session].push_back(rec);
    match_gate_cancels(session);
  endfunction

  // Pair the gate cancels of a session in order, the stream's with the model's
  function void match_gate_cancels(int session);
    while (gate_seen[session].size() > 0 && gate_expected[session].size() > 0) begin
      audit_rec_t rec = gate_seen[session].pop_front();
      szp_tb_audit_gate_cancel item = gate_expected[session].pop_front();
      audit_rec_t want = item.rec;
      want.slot = rec.slot;
      want.timestamp = timestamp_of(longint'(rec.slot) + LEDGER_STAGE);
      want.audit_sequence = rec.audit_sequence;
      gate_cancels_checked++;
      if (longint'(rec.slot) + LEDGER_STAGE >= item.first_beat) begin
        error($sformatf(
              "audit record %0d: gate cancel of slot %0d left on m_ord at cycle %0d",
              rec.audit_sequence,
              rec.slot,
              item.first_beat
              ));
      end
      if (last_commit_slot >= 0 && longint'(rec.slot) + LEDGER_STAGE < last_commit_slot) begin
        error($sformatf(
              "audit record %0d of slot %0d follows the commit of cycle %0d",
              rec.audit_sequence,
              rec.slot,
              last_commit_slot
              ));
      end
      compare(want, rec);
    end
  endfunction

  // A commit record carries only its own fields
  function void check_commit(audit_rec_t rec);
    audit_rec_t want = '0;
    if (commit_cycles.size() == 0) begin
      error($sformatf("audit record %0d is a commit that was never written", rec.audit_sequence));
      return;
    end
    want.kind = AUDIT_COMMIT;
    want.slot = commit_cycles[0][31:0];
    want.timestamp = timestamp_of(commit_cycles[0]);
    want.epoch = commit_epochs[0][EPOCH_FIELD_W-1:0];
    want.audit_sequence = rec.audit_sequence;
    last_commit_slot = commit_cycles.pop_front();
    void'(commit_epochs.pop_front());
    commits_checked++;
    compare(want, rec);
  endfunction

  function void check_record(audit_rec_t rec, audit_rec_t want);
    want.audit_sequence = rec.audit_sequence;
    records_checked++;
    if (rec.kind == AUDIT_EXEC_FLAGGED) flagged_checked++;
    if (last_commit_slot >= 0 && longint'(rec.slot) + LEDGER_STAGE < last_commit_slot) begin
      error($sformatf(
            "audit record %0d of slot %0d follows the commit of cycle %0d",
            rec.audit_sequence,
            rec.slot,
            last_commit_slot
            ));
    end
    compare(want, rec);
  endfunction

  function void compare(audit_rec_t want, audit_rec_t rec);
    if (rec === want) return;
    mismatches++;
    error($sformatf(
          "audit record %0d differs:%s (expected/seen)", rec.audit_sequence, field_diff(want, rec)
          ));
  endfunction

  static function string field_diff(audit_rec_t want, audit_rec_t rec);
    string text = "";
    if (want.timestamp !== rec.timestamp)
      text = {text, $sformatf(" timestamp %0d/%0d", want.timestamp, rec.timestamp)};
    if (want.epoch !== rec.epoch) text = {text, $sformatf(" epoch %0d/%0d", want.epoch, rec.epoch)};
    if (want.slot !== rec.slot) text = {text, $sformatf(" slot %0d/%0d", want.slot, rec.slot)};
    if (want.kind !== rec.kind) text = {text, $sformatf(" kind %0d/%0d", want.kind, rec.kind)};
    if (want.session !== rec.session)
      text = {text, $sformatf(" session %0d/%0d", want.session, rec.session)};
    if (want.reason !== rec.reason)
      text = {text, $sformatf(" reason %0d/%0d", want.reason, rec.reason)};
    if (want.seq_num !== rec.seq_num)
      text = {text, $sformatf(" seq_num %0d/%0d", want.seq_num, rec.seq_num)};
    if (want.handle !== rec.handle)
      text = {text, $sformatf(" handle %0d/%0d", want.handle, rec.handle)};
    if (want.generation !== rec.generation)
      text = {text, $sformatf(" generation %0d/%0d", want.generation, rec.generation)};
    if (want.msg_type !== rec.msg_type)
      text = {text, $sformatf(" msg_type %02h/%02h", want.msg_type, rec.msg_type)};
    if (want.coid !== rec.coid) text = {text, $sformatf(" coid %0d/%0d", want.coid, rec.coid)};
    if (want.account !== rec.account)
      text = {text, $sformatf(" account %0d/%0d", want.account, rec.account)};
    if (want.side !== rec.side) text = {text, $sformatf(" side %0d/%0d", want.side, rec.side)};
    if (want.tif !== rec.tif) text = {text, $sformatf(" tif %0d/%0d", want.tif, rec.tif)};
    if (want.flags !== rec.flags)
      text = {text, $sformatf(" flags %02h/%02h", want.flags, rec.flags)};
    if (want.anomaly !== rec.anomaly)
      text = {text, $sformatf(" anomaly %02h/%02h", want.anomaly, rec.anomaly)};
    if (want.instrument !== rec.instrument)
      text = {text, $sformatf(" instrument %0d/%0d", want.instrument, rec.instrument)};
    if (want.price !== rec.price)
      text = {text, $sformatf(" price %0d/%0d", $signed(want.price), $signed(rec.price))};
    if (want.quantity !== rec.quantity)
      text = {text, $sformatf(" quantity %0d/%0d", want.quantity, rec.quantity)};
    if (want.reserved !== rec.reserved) text = {text, " reserved"};
    return text;
  endfunction

  function void error(string text);
    szp_tb_log::error(text);
  endfunction

  // Every expected record must have arrived
  function void finish();
    int gate_missing = 0;
    int gate_unmatched = 0;
    for (int session = 0; session < MAX_SESSIONS; session++) begin
      gate_missing += gate_expected[session].size();
      gate_unmatched += gate_seen[session].size();
    end
    if (expected.size() != 0 || seen.size() != 0 || commit_cycles.size() != 0) begin
      szp_tb_log::error($sformatf(
                        "audit stream ends with %0d records missing, %0d unmatched, %0d commits missing",
                        expected.size(),
                        seen.size(),
                        commit_cycles.size()
                        ));
    end
    if (gate_missing != 0 || gate_unmatched != 0) begin
      szp_tb_log::error($sformatf(
                        "audit stream ends with %0d gate cancel records missing and %0d unmatched",
                        gate_missing,
                        gate_unmatched
                        ));
    end
    $display(
        "audit: %0d decision and report records checked (%0d flagged reports), %0d gate cancels, %0d commits, %0d cut off by a reset, peak FIFO bound %0d",
        records_checked, flagged_checked, gate_cancels_checked, commits_checked, lost_at_reset,
        peak);
  endfunction
endclass
