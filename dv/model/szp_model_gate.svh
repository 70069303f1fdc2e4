// Transaction-level model of the gate

class szp_model_order;
  int handle;
  int generation;
  int session;
  int account;
  u64_t instrument;
  bit sell;
  u64_t coid;
  longint quantity;
  longint filled;
  logic [PRICE_W-1:0] price;
  bit replace_pending;
  longint new_quantity;
  logic [PRICE_W-1:0] new_price;
  bit cancel_pending;
  bit live;
  longint replace_slot;
  longint cancel_slot;
  longint ledger;
endclass

class szp_model_account;
  wide_t open_buy;
  wide_t open_sell;
  wide_t net;
  wide_t gross;
endclass

class szp_model_entry;
  wide_t position;
  wide_t open_buy_qty;
  wide_t open_sell_qty;
  wide_t net;
endclass

// Effects of one execution report, kept for the checks that follow
class szp_exec_result;
  logic [ANOMALY_W-1:0] anomaly;
  bit matched;
  int handle;
endclass

class szp_gate_model;
  // Places of a key in its two buckets and the stash
  localparam int KEY_PLACES = 12;

  // Ends of the sums that fills feed
  localparam wide_t NET_LOW = -(wide_t'(1) << 103);
  localparam wide_t NET_HIGH = (wide_t'(1) << 103) - 1;
  localparam wide_t POSITION_LOW = -(wide_t'(1) << 63);
  localparam wide_t POSITION_HIGH = (wide_t'(1) << 63) - 1;
  localparam wide_t GROSS_HIGH = (wide_t'(1) << 104) - 1;

  int num_sessions;
  int num_accounts;
  int num_instruments;
  int num_handles;
  int position_reserve;

  // Configuration
  szp_limit_table account_limits;
  szp_limit_table instrument_limits;
  szp_limit_table session_limits;
  szp_limit_table global_limits;
  szp_instrument_map instruments;
  szp_reference_table references;
  szp_model_registers registers;
  longint commit_cycles[$];
  u64_t epoch_base;

  // Framing
  u64_t expected_order_seq[MAX_SESSIONS];
  u64_t expected_exec_seq[MAX_SESSIONS];

  // Order table and handles
  szp_model_order orders[int];
  int generation[int];
  int next_fresh;
  int free_handles[$];
  longint free_slots[$];
  int live_count;
  int coid_map[MAX_SESSIONS][u64_t];

  // Ledgers
  szp_model_account accounts[int];
  szp_model_entry entries[u64_t];

  // Hash table contents that the capacity rules need: COID and entry keys that left their table
  // recently, the ledger cycles at which orders became terminal, and the rows of each entry key
  logic [95:0] gone_keys[$];
  longint gone_cycles[$];
  bit gone_coid[$];
  longint terminal_cycles[$];
  szp_model_rows coid_rows;
  szp_model_rows entry_rows;
  longint last_ledger;

  // Ledger cycles at which entries were freed or allocated, for the waiting-removals rule
  longint entry_event_cycles[$];
  bit entry_event_freed[$];

  // Whether the design found the table full for the next fill whose outcome is free (-1 unknown)
  int fill_full_seen;
  int free_fills;
  int free_fills_full;

  // Independent sums for the invariants, exact, with the end that each first reached
  wide_t fill_quantity[u64_t];
  wide_t fill_notional[int];
  wide_t quantity_end[u64_t];
  wide_t notional_end[int];

  // Statistics
  int anomaly_count;
  int anomaly_kinds[ANOMALY_W];
  int reason_count[int];
  int accepted_count;
  int epoch_limit_checks;
  int epoch_index_choices;
  int rejected_count;
  int exec_count;
  int errors;
  string last_error;

  // Kill switch, cancel on disconnect and gate cancels
  szp_kill_model kill;

  // Session and account rate buckets
  szp_model_rate rate;

  function new(int num_sessions, int num_accounts, int num_instruments, int num_handles);
    this.num_sessions = num_sessions;
    this.num_accounts = num_accounts;
    this.num_instruments = num_instruments;
    this.num_handles = num_handles;
    position_reserve = 64;
    account_limits = new();
    instrument_limits = new();
    session_limits = new();
    global_limits = new();
    instruments = new();
    references = new();
    registers = new(num_sessions, num_accounts, num_instruments);
    kill = new(this, num_sessions, num_accounts);
    rate = new();
    reset();
    if (!szp_model_hash::self_check()) error("the hash functions differ from the check values");
  endfunction

  // Clear everything a reset clears
  function void reset();
    account_limits.clear();
    instrument_limits.clear();
    session_limits.clear();
    global_limits.clear();
    instruments.clear();
    references.clear();
    commit_cycles.delete();
    epoch_base = 0;
    gone_keys.delete();
    gone_cycles.delete();
    gone_coid.delete();
    terminal_cycles.delete();
    entry_event_cycles.delete();
    entry_event_freed.delete();
    fill_full_seen = -1;
    free_fills = 0;
    free_fills_full = 0;
    if (coid_rows == null) coid_rows = new(num_handles / 4);
    if (entry_rows == null) entry_rows = new(num_handles / 4);
    coid_rows.clear();
    entry_rows.clear();
    last_ledger = 0;
    for (int session = 0; session < MAX_SESSIONS; session++) begin
      expected_order_seq[session] = 1;
      expected_exec_seq[session]  = 1;
      coid_map[session].delete();
    end
    orders.delete();
    generation.delete();
    next_fresh = 0;
    free_handles.delete();
    free_slots.delete();
    live_count = 0;
    accounts.delete();
    entries.delete();
    fill_quantity.delete();
    fill_notional.delete();
    quantity_end.delete();
    notional_end.delete();
    anomaly_count = 0;
    for (int kind = 0; kind < ANOMALY_W; kind++) anomaly_kinds[kind] = 0;
    kill.reset();
    rate.reset();
  endfunction

  // Rate settings of the record's session and the global entry in its epoch
  function void rate_settings(szp_txn txn, output int values[8]);
    logic [LIMIT_ENTRY_W-1:0] session_entry;
    logic [LIMIT_ENTRY_W-1:0] global_entry;
    void'(session_limits.lookup(txn.session, txn.epoch, session_entry));
    void'(global_limits.lookup(0, txn.epoch, global_entry));
    szp_model_rate::settings(session_entry, global_entry, values);
  endfunction

  function void error(string text);
    errors++;
    last_error = text;
    $display("ERROR model: %s", text);
  endfunction

  // Helpers
  static function wide_t magnitude_of(logic [PRICE_W-1:0] price);
    wide_t value = wide_t'($signed(price));
    return value < 0 ? -value : value;
  endfunction

  static function wide_t absolute(wide_t value);
    return value < 0 ? -value : value;
  endfunction

  static function wide_t positive(wide_t value);
    return value < 0 ? 0 : value;
  endfunction

  // Signed sums stay at an end from the change that reaches it
  static function wide_t pinned_add(wide_t sum, wide_t change, wide_t low, wide_t high);
    if (sum == low || sum == high) return sum;
    sum += change;
    if (sum <= low) return low;
    if (sum >= high) return high;
    return sum;
  endfunction

  static function bit at_end(wide_t sum, wide_t low, wide_t high);
    return sum == low || sum == high;
  endfunction

  // G has only its upper end, because zero is an ordinary value
  function wide_t gross_add(wide_t gross, wide_t change);
    if (gross == GROSS_HIGH) return gross;
    gross += change;
    if (gross < 0) error($sformatf("gross position fell to %0d", gross));
    return gross >= GROSS_HIGH ? GROSS_HIGH : gross;
  endfunction

  // First end that an exact running sum reached, zero while it is inside
  static function wide_t end_reached(wide_t previous, wide_t sum, wide_t low, wide_t high);
    if (previous != 0) return previous;
    if (sum <= low) return low;
    if (sum >= high) return high;
    return 0;
  endfunction

  static function u64_t entry_key(int account, u64_t instrument);
    return (u64_t'(account) << 32) | (instrument & 64'hFFFF_FFFF);
  endfunction

  function szp_model_account account_row(int account);
    if (!accounts.exists(account)) begin
      szp_model_account row = new();
      row.open_buy = 0;
      row.open_sell = 0;
      row.net = 0;
      row.gross = 0;
      accounts[account] = row;
    end
    return accounts[account];
  endfunction

  function int free_entries();
    return num_handles - entries.num();
  endfunction

  // Epochs
  function u64_t epoch_at(longint cycle);
    u64_t epoch = epoch_base;
    foreach (commit_cycles[position]) begin
      if (commit_cycles[position] + COMMIT_LAG <= cycle) epoch++;
    end
    return epoch;
  endfunction

  function void commit(longint cycle);
    commit_cycles.push_back(cycle);
  endfunction

  // Committed epoch, which counts a commit from its own write cycle
  function u64_t committed_epoch(longint cycle);
    u64_t epoch = epoch_base;
    foreach (commit_cycles[position]) if (commit_cycles[position] <= cycle) epoch++;
    return epoch;
  endfunction

  // A staged entry applies from the first commit after its command was written
  function void stage(logic [TABLE_SEL_W-1:0] table_select, int index,
                      logic [LIMIT_ENTRY_W-1:0] value, longint done_cycle);
    u64_t tag = committed_epoch(done_cycle) + 1;
    case (table_select)
      TABLE_ACCOUNT: account_limits.stage(index, tag, value);
      TABLE_INSTRUMENT: instrument_limits.stage(index, tag, value);
      TABLE_SESSION: session_limits.stage(index, tag, value);
      default: global_limits.stage(index, tag, value);
    endcase
  endfunction

  // Slot of a record
  function longint slot_of(longint done_cycle, int session);
    longint slot = done_cycle + 1;
    while (slot % num_sessions != session) slot++;
    return slot;
  endfunction

  // Framing of an order or execution record, which also moves the expected number
  function int frame(szp_txn txn);
    order_rec_t rec = txn.order();
    int reason = 0;
    bit keep_ok = 1;
    bit type_ok;
    if (txn.long_record || txn.beats.size() != RECORD_BEATS) reason = REASON_MALFORMED_LENGTH;
    foreach (txn.keeps[beat]) begin
      if (beat < RECORD_BEATS && txn.keeps[beat] != 8'hFF) keep_ok = 0;
    end
    if (txn.kind == KIND_ORDER) begin
      type_ok = rec.msg_type inside {TYPE_NEW, TYPE_CANCEL, TYPE_REPLACE};
    end else begin
      type_ok = rec.msg_type inside {[EXEC_ACK : EXEC_REPLACE_REJECTED]};
    end
    if (reason == 0 && !keep_ok) reason = REASON_MALFORMED_KEEP;
    if (reason == 0 && !type_ok) reason = REASON_UNKNOWN_TYPE;
    if (reason == 0 && rec.session != txn.session) reason = REASON_WRONG_SESSION;
    if (reason == 0) begin
      if (txn.kind == KIND_ORDER) begin
        if (rec.seq_num != expected_order_seq[txn.session][31:0]) reason = REASON_SEQUENCE;
        else expected_order_seq[txn.session]++;
      end else begin
        if (rec.seq_num != expected_exec_seq[txn.session][31:0]) reason = REASON_SEQUENCE;
        else expected_exec_seq[txn.session]++;
      end
    end
    if (reason == 0 && txn.kind == KIND_ORDER && rec.msg_type != TYPE_CANCEL) begin
      if (rec.side > SIDE_SELL || rec.tif > TIF_GTC || rec.quantity == 0) reason = REASON_BAD_FIELD;
    end
    return reason;
  endfunction

  // Live order of a session by COID
  function szp_model_order live_order(int session, u64_t coid);
    if (!coid_map[session].exists(coid)) return null;
    return orders[coid_map[session][coid]];
  endfunction

  // Reserved notional and quantity of an order
  static function wide_t reserved_notional(szp_model_order order);
    wide_t leaves;
    wide_t amount;
    wide_t pending;
    if (!order.live) return 0;
    leaves = positive(order.quantity - order.filled);
    amount = magnitude_of(order.price) * leaves;
    if (order.replace_pending) begin
      pending = magnitude_of(order.new_price) * positive(order.new_quantity - order.filled);
      if (pending > amount) amount = pending;
    end
    return amount;
  endfunction

  static function wide_t reserved_quantity(szp_model_order order);
    wide_t amount;
    wide_t pending;
    if (!order.live) return 0;
    amount = positive(order.quantity - order.filled);
    if (order.replace_pending) begin
      pending = positive(order.new_quantity - order.filled);
      if (pending > amount) amount = pending;
    end
    return amount;
  endfunction

  // Static checks for every reference state the order may see
  function void static_reasons(order_rec_t rec, int index, longint order_done, longint slot,
                               u64_t epoch, ref int reasons[$]);
    szp_instrument_entry limits = new();
    logic [31:0] max_age;
    logic [LIMIT_ENTRY_W-1:0] raw;
    szp_reference_state options[$];
    wide_t magnitude = magnitude_of(rec.price);
    wide_t tick;
    reasons.delete();
    void'(instrument_limits.lookup(index, epoch, raw));
    limits.unpack(raw);
    if (!global_limits.lookup(0, epoch, raw)) raw = '0;
    max_age = raw[31:0];
    if (limits.restricted) begin
      reasons.push_back(REASON_RESTRICTED);
      return;
    end
    if (limits.halted) begin
      reasons.push_back(REASON_HALTED);
      return;
    end
    if (rec.quantity > limits.max_quantity) begin
      reasons.push_back(REASON_MAX_QUANTITY);
      return;
    end

    // Check the tick by plain division, independent of the inverse constants
    if (limits.tick_odd != 0) begin
      tick = wide_t'(limits.tick_odd) << limits.tick_shift;
      if (magnitude % tick != 0) begin
        reasons.push_back(REASON_TICK_SIZE);
        return;
      end
    end

    references.candidates(index, order_done, options);
    foreach (options[k]) begin
      int verdicts[$];
      reference_reasons(rec, limits, max_age, options[k], slot, verdicts);
      foreach (verdicts[v]) add_unique(reasons, verdicts[v]);
    end
  endfunction

  function int notional_reason(order_rec_t rec, szp_instrument_entry limits);
    wide_t notional = magnitude_of(rec.price) * wide_t'(rec.quantity);
    return notional > wide_t'(limits.max_notional) ? REASON_MAX_NOTIONAL : REASON_NONE;
  endfunction

  // The age is taken at the order's cycle S+4 against the stamp of cycle T_ref+1
  function void reference_reasons(order_rec_t rec, szp_instrument_entry limits,
                                  logic [31:0] max_age, szp_reference_state state, longint slot,
                                  ref int reasons[$]);
    wide_t reference_price;
    wide_t distance;
    u64_t  age;
    reasons.delete();

    // Presence and age matter only with NEEDS_REFERENCE
    if (limits.needs_reference && !state.valid) begin
      reasons.push_back(REASON_NO_REFERENCE);
      return;
    end
    if (limits.needs_reference && max_age != 0) begin
      age = ptp_at(slot + 4) - ptp_at(state.done_cycle + 1);
      if (age > u64_t'(max_age)) begin
        reasons.push_back(REASON_STALE_REFERENCE);
        return;
      end
    end

    // Collar around any reference price present
    if (state.valid && limits.collar_bps != 0) begin
      reference_price = wide_t'($signed(state.price));
      distance = absolute(wide_t'($signed(rec.price)) - reference_price);
      if (distance * 10000 > wide_t'(limits.collar_bps) * absolute(reference_price)) begin
        add_unique(reasons, REASON_PRICE_COLLAR);
        return;
      end
    end
    add_unique(reasons, notional_reason(rec, limits));
  endfunction

  static function void add_unique(ref int values[$], input int value);
    foreach (values[k]) if (values[k] == value) return;
    values.push_back(value);
  endfunction

  // PTP time seen by the design in a cycle, set by the testbench
  u64_t ptp_base;
  function u64_t ptp_at(longint cycle);
    return ptp_base + u64_t'((cycle * 256) / 100);
  endfunction

  // Exposure checks of a new order or replace
  function int exposure_reason(order_rec_t rec, u64_t epoch, wide_t reserve_delta, wide_t qty_delta,
                               int index);
    szp_account_entry limits = new();
    szp_instrument_entry instrument = new();
    logic [LIMIT_ENTRY_W-1:0] raw;
    szp_model_account row = account_row(rec.account);
    u64_t key = entry_key(rec.account, rec.instrument);
    wide_t position = 0;
    wide_t open_buy_qty = 0;
    wide_t open_sell_qty = 0;
    bit sell = rec.side == SIDE_SELL;
    bit reducing;
    bit net_pinned = at_end(row.net, NET_LOW, NET_HIGH);
    bit position_pinned;
    void'(account_limits.lookup(rec.account, epoch, raw));
    limits.unpack(raw);
    void'(instrument_limits.lookup(index, epoch, raw));
    instrument.unpack(raw);
    if (entries.exists(key)) begin
      position = entries[key].position;
      open_buy_qty = entries[key].open_buy_qty;
      open_sell_qty = entries[key].open_sell_qty;
    end

    // A sum at an end stands for an unknown amount beyond it, so its limits fail on both sides
    position_pinned = at_end(position, POSITION_LOW, POSITION_HIGH);
    if (!sell) begin
      reducing = !position_pinned && position + open_buy_qty + qty_delta <= 0;
      if (!reducing && row.open_buy + reserve_delta > wide_t'(limits.open_buy))
        return REASON_OPEN_BUY_LIMIT;
      if (net_pinned || row.net + row.open_buy + reserve_delta > wide_t'(limits.net_long))
        return REASON_NET_LONG_LIMIT;
      if (!reducing && row.gross + row.open_buy + row.open_sell + reserve_delta > wide_t'(limits.gross)) begin
        return REASON_GROSS_LIMIT;
      end
      if (!reducing && (position_pinned ||
                        position + open_buy_qty + qty_delta > wide_t'(instrument.max_long))) begin
        return REASON_POSITION_LONG_LIMIT;
      end
    end else begin
      reducing = !position_pinned && position - open_sell_qty - qty_delta >= 0;
      if (!reducing && row.open_sell + reserve_delta > wide_t'(limits.open_sell))
        return REASON_OPEN_SELL_LIMIT;
      if (net_pinned || row.open_sell + reserve_delta - row.net > wide_t'(limits.net_short))
        return REASON_NET_SHORT_LIMIT;
      if (!reducing && row.gross + row.open_buy + row.open_sell + reserve_delta > wide_t'(limits.gross)) begin
        return REASON_GROSS_LIMIT;
      end
      if (!reducing && (position_pinned ||
                        open_sell_qty + qty_delta - position > wide_t'(instrument.max_short))) begin
        return REASON_POSITION_SHORT_LIMIT;
      end
    end
    return REASON_NONE;
  endfunction

  // Every reason the design may give an order at its serialization point
  function void decide(szp_txn txn, ref int reasons[$]);
    order_rec_t rec = txn.order();
    logic [LIMIT_ENTRY_W-1:0] raw;
    szp_account_entry limits = new();
    szp_model_order target;
    int order_reason = REASON_NONE;
    int options[$];
    bit is_new = rec.msg_type == TYPE_NEW;
    bit is_cancel = rec.msg_type == TYPE_CANCEL;
    int rates[8];
    int rate_reason;
    reasons.delete();
    if (txn.frame_reason != REASON_NONE) begin
      reasons.push_back(txn.frame_reason);
      return;
    end

    // Account
    if (rec.account >= num_accounts) begin
      reasons.push_back(REASON_UNKNOWN_ACCOUNT);
      return;
    end
    void'(account_limits.lookup(rec.account, txn.epoch, raw));
    limits.unpack(raw);
    if (!limits.enabled) begin
      reasons.push_back(REASON_UNKNOWN_ACCOUNT);
      return;
    end

    // Message buckets
    rate_settings(txn, rates);
    rate_reason = rate.message_reason(txn.session, int'(rec.account), 1, txn.slot, rates);
    if (rate_reason != REASON_NONE) begin
      reasons.push_back(rate_reason);
      return;
    end

    // Kill of every session, the record's session or its account
    if (!is_cancel && kill.killed(txn.session, int'(rec.account), txn.done_cycle)) begin
      reasons.push_back(REASON_KILLED);
      return;
    end

    // Order matching and pending rules
    target = live_order(txn.session, rec.coid);
    if (is_new) begin
      if (target != null) order_reason = REASON_DUPLICATE_COID;
    end else if (target == null) begin
      order_reason = REASON_UNKNOWN_ORDER;
    end else if (target.account != rec.account || target.instrument != rec.instrument ||
                 target.sell != (rec.side == SIDE_SELL) || rec.side > SIDE_SELL) begin
      order_reason = REASON_ORDER_MISMATCH;
    end else if (target.cancel_pending) begin
      order_reason = REASON_CANCEL_PENDING;
    end else if (!is_cancel && target.replace_pending) begin
      order_reason = REASON_REPLACE_PENDING;
    end else if (!is_cancel && longint'(rec.quantity) <= target.filled) begin
      order_reason = REASON_QTY_BELOW_FILLED;
    end

    // Cancels take no further check
    if (is_cancel) begin
      reasons.push_back(order_reason);
      return;
    end

    // Instrument, then static, exposure and capacity
    instruments.candidates(rec.instrument, txn.slot, options);
    foreach (options[k]) begin
      int statics[$];
      if (options[k] < 0) begin
        add_unique(reasons, REASON_UNKNOWN_INSTRUMENT);
        continue;
      end
      if (order_reason != REASON_NONE) begin
        add_unique(reasons, order_reason);
        continue;
      end
      static_reasons(rec, options[k], txn.done_cycle, txn.slot, txn.epoch, statics);
      foreach (statics[v]) begin
        int late;
        if (statics[v] != REASON_NONE) begin
          add_unique(reasons, statics[v]);
          continue;
        end
        late = late_reason(txn, target, options[k]);
        if (is_new && late inside {REASON_NONE, REASON_CAPACITY_POSITIONS} &&
            coid_no_room(txn.session, rec.coid)) begin
          add_unique(reasons, REASON_CAPACITY_COID);
          continue;
        end
        add_unique(reasons, late);
        if (late == REASON_NONE || late == REASON_CAPACITY_POSITIONS)
          capacity_options(txn, reasons);
      end
    end
  endfunction

  // Exposure and capacity, which depend only on the ledgers
  function int late_reason(szp_txn txn, szp_model_order target, int index);
    order_rec_t rec = txn.order();
    wide_t reserve_delta;
    wide_t qty_delta;
    int reason;
    int rates[8];

    // Order buckets
    rate_settings(txn, rates);
    reason = rate.order_reason(txn.session, int'(rec.account), 1, txn.slot, rates);
    if (reason != REASON_NONE) return reason;

    if (rec.msg_type == TYPE_NEW) begin
      reserve_delta = magnitude_of(rec.price) * wide_t'(rec.quantity);
      qty_delta = wide_t'(rec.quantity);
    end else begin
      replace_deltas(target, rec, reserve_delta, qty_delta);
    end
    if (rec.msg_type == TYPE_NEW || reserve_delta != 0 || qty_delta != 0) begin
      reason = exposure_reason(rec, txn.epoch, reserve_delta, qty_delta, index);
      if (reason != REASON_NONE) return reason;
    end
    if (rec.msg_type == TYPE_NEW) begin
      if (next_handle(txn.slot) < 0) return REASON_CAPACITY_ORDERS;
      if (!entries.exists(
              entry_key(rec.account, rec.instrument)
          ) && (free_entries() <= position_reserve ||
                pair_no_room(entry_key(rec.account, rec.instrument)))) begin
        return REASON_CAPACITY_POSITIONS;
      end
    end
    return REASON_NONE;
  endfunction

  // Refusals that the hash tables may make in place of the reason above, as the capacity rules
  // allow
  function void capacity_options(szp_txn txn, ref int reasons[$]);
    order_rec_t rec = txn.order();
    u64_t pair = entry_key(rec.account, rec.instrument);
    longint ledger = txn.slot + LEDGER_STAGE;
    if (rec.msg_type == TYPE_NEW && coid_refusal_free(txn.session, rec.coid, ledger))
      add_unique(reasons, REASON_CAPACITY_COID);
    if (!entries.exists(pair) && (entries_sharing(pair, ledger) >= 8 || removals_may_wait(ledger)))
      add_unique(reasons, REASON_CAPACITY_POSITIONS);
  endfunction

  function void replace_deltas(szp_model_order target, order_rec_t rec, output wide_t reserve_delta,
                               output wide_t qty_delta);
    szp_model_order after = new();
    after.live = 1;
    after.quantity = target.quantity;
    after.filled = target.filled;
    after.price = target.price;
    after.replace_pending = 1;
    after.new_quantity = rec.quantity;
    after.new_price = rec.price;
    reserve_delta = positive(reserved_notional(after) - reserved_notional(target));
    qty_delta = positive(reserved_quantity(after) - reserved_quantity(target));
  endfunction

  // Handle the next accepted new order takes, where a freed handle waits 3 slots
  function int next_handle(longint slot);
    if (next_fresh < num_handles) return next_fresh;
    if (free_handles.size() == 0 || free_slots[0] + 3 > slot) return -1;
    return free_handles[0];
  endfunction

  function int next_generation(int handle);
    if (!generation.exists(handle)) return 0;
    return (generation[handle] + 1) % 256;
  endfunction

  // Apply an order decision at L and return the order it acts on
  function szp_model_order apply_order(szp_txn txn, int reason);
    order_rec_t rec = txn.order();
    szp_model_order order;
    wide_t notional_before;
    wide_t quantity_before;
    int handle;
    int rates[8];
    reason_count[reason]++;
    last_ledger = txn.slot + LEDGER_STAGE;

    // Every framed record draws on its buckets, whatever its decision
    if (txn.frame_reason == REASON_NONE) begin
      rate_settings(txn, rates);
      rate.charge(txn.session, int'(rec.account), rec.account < num_accounts, txn.slot, rates,
                  reason == REASON_NONE && rec.msg_type != TYPE_CANCEL);
    end
    if (reason != REASON_NONE) begin
      rejected_count++;
      if (txn.frame_reason != REASON_NONE || rec.msg_type == TYPE_NEW) return null;
      return live_order(txn.session, rec.coid);
    end
    accepted_count++;
    case (rec.msg_type)
      TYPE_NEW: begin
        handle = next_handle(txn.slot);
        if (handle < 0) begin
          error("accepted a new order with no free handle");
          return null;
        end
        if (next_fresh < num_handles) next_fresh++;
        else begin
          void'(free_handles.pop_front());
          void'(free_slots.pop_front());
        end
        generation[handle] = next_generation(handle);
        order = new();
        order.handle = handle;
        order.generation = generation[handle];
        order.session = txn.session;
        order.account = rec.account;
        order.instrument = rec.instrument;
        order.sell = rec.side == SIDE_SELL;
        order.coid = rec.coid;
        order.quantity = rec.quantity;
        order.filled = 0;
        order.price = rec.price;
        order.live = 0;
        order.ledger = txn.slot + LEDGER_STAGE;
        orders[handle] = order;
        coid_map[txn.session][rec.coid] = handle;
        coid_rows.add(szp_model_hash::coid_key(txn.session, rec.coid));
        live_count++;
        notional_before = 0;
        quantity_before = 0;
        order.live = 1;
        settle(order, notional_before, quantity_before, txn.slot);
      end
      TYPE_CANCEL: begin
        order = live_order(txn.session, rec.coid);
        order.cancel_pending = 1;
        order.cancel_slot = txn.slot;
        kill.order_cancelled(order, txn.slot);
      end
      default: begin
        order = live_order(txn.session, rec.coid);
        notional_before = reserved_notional(order);
        quantity_before = reserved_quantity(order);
        order.replace_pending = 1;
        order.replace_slot = txn.slot;
        order.new_quantity = rec.quantity;
        order.new_price = rec.price;
        settle(order, notional_before, quantity_before, txn.slot);
      end
    endcase
    if (rec.msg_type != TYPE_CANCEL) check_epoch_limits(txn, order, notional_before, quantity_before);
    return order;
  endfunction

  // Check an accepted order's account and pair against the limits of its stamped epoch once the
  // order is applied. Only an order that raised its R or Q is checked, because one that raised
  // neither passes every exposure limit.
  function void check_epoch_limits(szp_txn txn, szp_model_order order, wide_t notional_before,
                                   wide_t quantity_before);
    order_rec_t rec = txn.order();
    szp_account_entry limits = new();
    logic [LIMIT_ENTRY_W-1:0] raw;
    szp_model_account row = account_row(order.account);
    u64_t key = entry_key(order.account, order.instrument);
    wide_t position = 0;
    wide_t buy_qty = 0;
    wide_t sell_qty = 0;
    wide_t open_total;
    int options[$];
    int indexes[$];
    bit reducing;
    string broken = "";
    string every_index = "";
    if (reserved_notional(order) <= notional_before && reserved_quantity(order) <= quantity_before)
      return;
    epoch_limit_checks++;
    void'(account_limits.lookup(order.account, txn.epoch, raw));
    limits.unpack(raw);
    if (entries.exists(key)) begin
      position = entries[key].position;
      buy_qty  = entries[key].open_buy_qty;
      sell_qty = entries[key].open_sell_qty;
    end
    open_total = row.gross + row.open_buy + row.open_sell;
    if (!limits.enabled) broken = {broken, " account disabled"};
    if (at_end(row.net, NET_LOW, NET_HIGH)) broken = {broken, " net at an end"};
    if (at_end(position, POSITION_LOW, POSITION_HIGH)) broken = {broken, " position at an end"};
    if (order.sell) begin
      reducing = !at_end(position, POSITION_LOW, POSITION_HIGH) && position - sell_qty >= 0;
      if (row.open_sell - row.net > wide_t'(limits.net_short)) broken = {broken, " net_short"};
      if (!reducing && row.open_sell > wide_t'(limits.open_sell)) broken = {broken, " open_sell"};
    end else begin
      reducing = !at_end(position, POSITION_LOW, POSITION_HIGH) && position + buy_qty <= 0;
      if (row.net + row.open_buy > wide_t'(limits.net_long)) broken = {broken, " net_long"};
      if (!reducing && row.open_buy > wide_t'(limits.open_buy)) broken = {broken, " open_buy"};
    end
    if (!reducing && open_total > wide_t'(limits.gross)) broken = {broken, " gross"};

    // Instrument limits under every index the order may have seen, broken only under all of them
    instruments.candidates(order.instrument, txn.slot, options);
    indexes = options.find(x) with (x >= 0);
    if (options.size() > 1) epoch_index_choices++;
    foreach (indexes[k]) begin
      string missed = instrument_breaches(indexes[k], txn.epoch, rec, order, reducing, position,
                                          buy_qty, sell_qty);
      if (missed == "") begin
        every_index = "";
        break;
      end
      every_index = indexes.size() == 1 ? missed :
          {every_index, $sformatf(" (index %0d)%s", indexes[k], missed)};
    end
    broken = {broken, every_index};
    if (broken != "") begin
      error($sformatf("accepted %s breaks the limits of epoch %0d:%s", txn.describe(), txn.epoch,
                      broken));
    end
  endfunction

  // Instrument limits of one index that an accepted order breaks
  function string instrument_breaches(int index, u64_t epoch, order_rec_t rec,
                                      szp_model_order order, bit reducing, wide_t position,
                                      wide_t buy_qty, wide_t sell_qty);
    szp_instrument_entry instrument = new();
    logic [LIMIT_ENTRY_W-1:0] raw;
    string broken = "";
    void'(instrument_limits.lookup(index, epoch, raw));
    instrument.unpack(raw);
    if (instrument.restricted || instrument.halted) broken = {broken, " restricted or halted"};
    if (longint'(rec.quantity) > longint'(instrument.max_quantity)) broken = {broken, " max_quantity"};
    if (magnitude_of(rec.price) * wide_t'(rec.quantity) > wide_t'(instrument.max_notional))
      broken = {broken, " max_notional"};
    if (!reducing && !order.sell && position + buy_qty > wide_t'(instrument.max_long))
      broken = {broken, " max_long"};
    if (!reducing && order.sell && sell_qty - position > wide_t'(instrument.max_short))
      broken = {broken, " max_short"};
    return broken;
  endfunction

  // Move the ledgers by the change of R and Q, and close a finished order
  function void settle(szp_model_order order, wide_t notional_before, wide_t quantity_before,
                       longint slot);
    szp_model_account row = account_row(order.account);
    u64_t key = entry_key(order.account, order.instrument);
    wide_t notional_delta;
    wide_t quantity_delta;
    bit closing = order.live && order.quantity - order.filled <= 0 && !order.replace_pending &&
        !order.cancel_pending;
    if (closing) order.live = 0;
    notional_delta = reserved_notional(order) - notional_before;
    quantity_delta = reserved_quantity(order) - quantity_before;
    if (order.sell) row.open_sell += notional_delta;
    else row.open_buy += notional_delta;
    if (quantity_delta != 0) begin
      szp_model_entry entry = entry_of(key);
      if (entry == null) error($sformatf("no positions entry for handle %0d", order.handle));
      else if (order.sell) entry.open_sell_qty += quantity_delta;
      else entry.open_buy_qty += quantity_delta;
    end
    if (!order.live) release_handle(order, slot);
  endfunction

  function void release_handle(szp_model_order order, longint slot);
    if (coid_map[order.session].exists(
            order.coid
        ) && coid_map[order.session][order.coid] == order.handle) begin
      coid_map[order.session].delete(order.coid);
      coid_rows.remove(szp_model_hash::coid_key(order.session, order.coid));
      left_table(szp_model_hash::coid_key(order.session, order.coid), 1, slot + LEDGER_STAGE);
    end
    terminal_cycles.push_back(slot + LEDGER_STAGE);
    free_handles.push_back(order.handle);
    free_slots.push_back(slot);
    live_count--;
    kill.order_closed(order, slot);
  endfunction

  // Find or allocate a positions entry, or null when none is free
  function szp_model_entry entry_of(u64_t key);
    if (!entries.exists(key)) begin
      szp_model_entry entry;
      if (free_entries() <= 0) return null;
      entry = new();
      entry.position = 0;
      entry.open_buy_qty = 0;
      entry.open_sell_qty = 0;
      entry.net = 0;
      entries[key] = entry;
      entry_rows.add({32'd0, key});
      entry_event(last_ledger, 0);
    end
    return entries[key];
  endfunction

  // Record a free or an allocation of an entry at a ledger cycle
  function void entry_event(longint ledger, bit freed);
    entry_event_cycles.push_back(ledger);
    entry_event_freed.push_back(freed);
    while (entry_event_cycles.size() > 4096) begin
      void'(entry_event_cycles.pop_front());
      void'(entry_event_freed.pop_front());
    end
  endfunction

  // A new entry may go to the stash and find it full while removals wait, which needs at least
  // five entries freed before the ledger stage since the last run of 16 cycles with no free or
  // allocation at a ledger stage
  function bit removals_may_wait(longint ledger);
    int freed = 0;
    longint later = ledger;
    for (int k = entry_event_cycles.size() - 1; k >= 0; k--) begin
      if (entry_event_cycles[k] >= ledger) continue;
      if (later - entry_event_cycles[k] > 16) break;
      if (entry_event_freed[k]) freed++;
      later = entry_event_cycles[k];
    end
    return freed >= 5;
  endfunction

  // Free every flat entry, taking its net notional out of the gross
  function void close_entries();
    u64_t flat[$];
    foreach (entries[key]) begin
      if (entries[key].position == 0 && entries[key].open_buy_qty == 0 &&
          entries[key].open_sell_qty == 0) begin
        flat.push_back(key);
      end
    end
    foreach (flat[k]) begin
      szp_model_account row = account_row(int'(flat[k] >> 32));
      row.gross = gross_add(row.gross, -absolute(entries[flat[k]].net));
      entries.delete(flat[k]);
      entry_rows.remove({32'd0, flat[k]});
      left_table({32'd0, flat[k]}, 0, last_ledger);
      entry_event(last_ledger, 1);
    end
  endfunction

  // Keep a key that left its table for the cycles in which it still counts
  function void left_table(logic [95:0] key, bit coid, longint ledger);
    gone_keys.push_back(key);
    gone_cycles.push_back(ledger);
    gone_coid.push_back(coid);
    while (gone_cycles.size() > 0 && gone_cycles[0] + 10 < ledger) begin
      void'(gone_keys.pop_front());
      void'(gone_cycles.pop_front());
      void'(gone_coid.pop_front());
    end
    while (terminal_cycles.size() > 0 && terminal_cycles[0] + 300 < ledger)
      void'(terminal_cycles.pop_front());
  endfunction

  // Keys of one table that share a row with a key at a ledger cycle, counting those that left
  // the table up to two cycles before
  function int sharing_gone(logic [95:0] key, bit coid, longint ledger, int rows);
    int count = 0;
    foreach (gone_keys[k]) begin
      if (gone_coid[k] != coid || gone_cycles[k] + 2 < ledger || gone_keys[k] == key) continue;
      if (szp_model_hash::share(gone_keys[k], key, rows)) count++;
    end
    return count;
  endfunction

  // A new order may be refused with CAPACITY_COID when eight other COIDs in the table share a row
  // with its key, or when four orders became terminal in the 256 cycles before its ledger stage
  function bit coid_refusal_free(int session, u64_t coid, longint ledger);
    logic [95:0] key = szp_model_hash::coid_key(session, coid);
    int terminal = 0;
    foreach (terminal_cycles[k])
      if (terminal_cycles[k] < ledger && terminal_cycles[k] + 256 >= ledger) terminal++;
    if (terminal >= 4) return 1;
    return coid_rows.sharing(key) + sharing_gone(key, 1, ledger, num_handles / 4) >= 8;
  endfunction

  // Twelve live COIDs that share both rows of a key fill its two buckets and the stash, so a new
  // order on that key must be refused
  function bit coid_no_room(int session, u64_t coid);
    return coid_rows.sharing_both(szp_model_hash::coid_key(session, coid)) >= KEY_PLACES;
  endfunction

  // Likewise twelve entries that share both rows of a pair leave no room for it
  function bit pair_no_room(u64_t pair);
    return entry_rows.sharing_both({32'd0, pair}) >= KEY_PLACES;
  endfunction

  // Entries in use that share a row with a pair, for the rule that an order or a fill needing a
  // new entry may find no room when eight do
  function int entries_sharing(u64_t pair, longint ledger);
    logic [95:0] key = {32'd0, pair};
    return entry_rows.sharing(key) + sharing_gone(key, 0, ledger, num_handles / 4);
  endfunction

  // Entries in use at a ledger cycle, counting those freed up to two cycles before
  function int entries_in_use(longint ledger);
    int count = entries.num();
    foreach (gone_keys[k]) begin
      if (gone_coid[k] || gone_cycles[k] + 2 < ledger) continue;
      if (!entries.exists(u64_t'(gone_keys[k]))) count++;
    end
    return count;
  endfunction

  // Whether a fill that needs a new entry for a pair may find the table full: every entry in use,
  // eight others in use sharing a row, or removals that may wait
  function bit fill_may_find_full(u64_t pair, longint ledger);
    return entries_in_use(ledger) >= num_handles || entries_sharing(pair, ledger) >= 8 ||
        removals_may_wait(ledger);
  endfunction

  // Whether a report is a fill whose new entry the design may take or find full. The scoreboard
  // learns which from the audit stream and sets fill_full_seen before the report is applied.
  function bit fill_full_free(szp_txn txn);
    exec_rec_t report = txn.exec();
    szp_model_order order;
    u64_t pair;
    if (txn.frame_reason != REASON_NONE) return 0;
    if (!(report.msg_type inside {EXEC_PARTIAL_FILL, EXEC_FILL})) return 0;
    order = match_report(report, txn.session, txn.slot);
    if (order != null) pair = entry_key(order.account, order.instrument);
    else if (report.account < num_accounts) pair = entry_key(report.account, report.instrument);
    else return 0;
    if (entries.exists(pair) || free_entries() <= 0 || pair_no_room(pair)) return 0;
    return fill_may_find_full(pair, txn.slot + LEDGER_STAGE);
  endfunction

  // Entry of a fill, or null when it finds the table full
  function szp_model_entry fill_entry(u64_t key);
    if (!entries.exists(key) && pair_no_room(key)) return null;
    if (!entries.exists(key) && fill_full_seen >= 0) begin
      free_fills++;
      if (fill_full_seen == 1) begin
        free_fills_full++;
        return null;
      end
    end
    return entry_of(key);
  endfunction

  // A fill reaches the position and the net notional
  function bit book_fill(int account, u64_t instrument, bit sell, longint quantity,
                         logic [PRICE_W-1:0] price);
    szp_model_account row = account_row(account);
    u64_t key = entry_key(account, instrument);
    szp_model_entry entry = fill_entry(key);
    wide_t notional = magnitude_of(price) * wide_t'(quantity);
    wide_t signed_quantity = sell ? -wide_t'(quantity) : wide_t'(quantity);
    wide_t signed_notional = sell ? -notional : notional;
    wide_t entry_before;
    row.net = pinned_add(row.net, signed_notional, NET_LOW, NET_HIGH);

    // Keep the exact sums beside the pinned ones for the invariants
    if (!fill_notional.exists(account)) begin
      fill_notional[account] = 0;
      notional_end[account]  = 0;
    end
    fill_notional[account] += signed_notional;
    notional_end[account] = end_reached(notional_end[account], fill_notional[account], NET_LOW,
                                        NET_HIGH);
    if (entry == null) return 0;

    // Move G by the change of the entry's pinned net notional
    entry_before = absolute(entry.net);
    entry.position = pinned_add(entry.position, signed_quantity, POSITION_LOW, POSITION_HIGH);
    entry.net = pinned_add(entry.net, signed_notional, NET_LOW, NET_HIGH);
    row.gross = gross_add(row.gross, absolute(entry.net) - entry_before);
    if (!fill_quantity.exists(key)) begin
      fill_quantity[key] = 0;
      quantity_end[key]  = 0;
    end
    fill_quantity[key] += signed_quantity;
    quantity_end[key] = end_reached(quantity_end[key], fill_quantity[key], POSITION_LOW,
                                    POSITION_HIGH);
    return 1;
  endfunction

  // Apply an execution report at L
  function szp_exec_result apply_exec(szp_txn txn);
    exec_rec_t report = txn.exec();
    szp_exec_result result = new();
    szp_model_order order = null;
    wide_t notional_before;
    wide_t quantity_before;
    bit is_fill = report.msg_type inside {EXEC_PARTIAL_FILL, EXEC_FILL};
    result.anomaly = '0;
    exec_count++;
    last_ledger = txn.slot + LEDGER_STAGE;
    if (txn.frame_reason != REASON_NONE) begin
      result.anomaly[ANOMALY_MALFORMED] = 1;
      fill_full_seen = -1;
      count_anomaly(result.anomaly);
      return result;
    end

    order = match_report(report, txn.session, txn.slot);
    result.matched = order != null;
    result.handle  = report.handle;

    if (order == null) begin
      if (is_fill) begin
        result.anomaly[ANOMALY_UNATTRIBUTED] = 1;
        if (report.account < num_accounts) begin
          if (!book_fill(
                  report.account,
                  report.instrument,
                  report.side == SIDE_SELL,
                  report.last_qty,
                  report.last_price
              )) begin
            result.anomaly[ANOMALY_POSITION_FULL] = 1;
          end
        end
      end else begin
        result.anomaly[ANOMALY_UNKNOWN] = 1;
      end
    end else if (!order.live) begin
      if (is_fill) begin
        result.anomaly[ANOMALY_LATE_FILL] = 1;
        if (!book_fill(
                order.account, order.instrument, order.sell, report.last_qty, report.last_price
            )) begin
          result.anomaly[ANOMALY_POSITION_FULL] = 1;
        end
      end else begin
        result.anomaly[ANOMALY_UNEXPECTED] = 1;
      end
    end else begin
      notional_before = reserved_notional(order);
      quantity_before = reserved_quantity(order);
      case (report.msg_type)
        EXEC_PARTIAL_FILL, EXEC_FILL: begin
          if (longint'(report.last_qty) > order.quantity - order.filled) begin
            result.anomaly[ANOMALY_OVERFILL] = 1;
          end
          order.filled += report.last_qty;
          if (order.filled > 64'hFFFF_FFFF) order.filled = 64'hFFFF_FFFF;
          if (!book_fill(
                  order.account, order.instrument, order.sell, report.last_qty, report.last_price
              )) begin
            result.anomaly[ANOMALY_POSITION_FULL] = 1;
          end

        end
        EXEC_CANCELLED, EXEC_REJECTED: order.live = 0;
        EXEC_REPLACED: begin
          if (order.replace_pending && txn.slot - order.replace_slot >= 8) begin
            order.quantity = order.new_quantity;
            order.price = order.new_price;
            order.replace_pending = 0;
          end else begin
            result.anomaly[ANOMALY_UNEXPECTED] = 1;
          end
        end
        EXEC_REPLACE_REJECTED: begin
          if (order.replace_pending && txn.slot - order.replace_slot >= 8)
            order.replace_pending = 0;
          else result.anomaly[ANOMALY_UNEXPECTED] = 1;
        end
        EXEC_CANCEL_REJECTED: begin
          if (order.cancel_pending && txn.slot - order.cancel_slot >= 8) order.cancel_pending = 0;
          else result.anomaly[ANOMALY_UNEXPECTED] = 1;
        end
        default: ;
      endcase
      if (!order.live) begin
        // Release everything left at the terminal transition
        order.live = 1;
        terminate(order, notional_before, quantity_before, txn.slot);
      end else begin
        settle(order, notional_before, quantity_before, txn.slot);
      end

      // A refusal that takes effect under a kill leaves the order owed a gate cancel
      if (report.msg_type inside {EXEC_CANCEL_REJECTED, EXEC_REPLACE_REJECTED} &&
          !result.anomaly[ANOMALY_UNEXPECTED] && order.live && !order.cancel_pending) begin
        kill.refused(order, txn.done_cycle, txn.slot + LEDGER_STAGE);
      end
    end
    close_entries();
    fill_full_seen = -1;
    count_anomaly(result.anomaly);
    return result;
  endfunction

  // Order a report names by handle, generation, COID, account, instrument, session and side, where
  // a side byte other than 1 reads as a buy. A report sees the handle's order only when that
  // order's new order reached L before the report's slot.
  function szp_model_order match_report(exec_rec_t report, int session, longint slot);
    szp_model_order order;
    if (!orders.exists(report.handle)) return null;
    order = orders[report.handle];
    if (order.ledger >= slot) return null;
    if (order.generation != report.generation || order.coid != report.coid ||
        order.account != report.account || order.instrument != report.instrument ||
        order.session != session || order.sell != (report.side == SIDE_SELL)) begin
      return null;
    end
    return order;
  endfunction

  function void terminate(szp_model_order order, wide_t notional_before, wide_t quantity_before,
                          longint slot);
    order.replace_pending = 0;
    order.cancel_pending = 0;
    order.live = 0;
    settle_released(order, notional_before, quantity_before, slot);
  endfunction

  function void settle_released(szp_model_order order, wide_t notional_before,
                                wide_t quantity_before, longint slot);
    szp_model_account row = account_row(order.account);
    szp_model_entry entry = entries.exists(
        entry_key(order.account, order.instrument)
    ) ? entries[entry_key(
        order.account, order.instrument
    )] : null;
    if (order.sell) row.open_sell -= notional_before;
    else row.open_buy -= notional_before;
    if (quantity_before != 0) begin
      if (entry == null)
        error($sformatf("no positions entry to release for handle %0d", order.handle));
      else if (order.sell) entry.open_sell_qty -= quantity_before;
      else entry.open_buy_qty -= quantity_before;
    end
    release_handle(order, slot);
  endfunction

  function void count_anomaly(logic [ANOMALY_W-1:0] anomaly);
    if (anomaly == 0) return;
    anomaly_count++;
    for (int kind = 0; kind < ANOMALY_W; kind++) if (anomaly[kind]) anomaly_kinds[kind]++;
  endfunction

  // Recompute the ledgers from the orders and the fills
  function void check_invariants(string where);
    wide_t open_buy[int];
    wide_t open_sell[int];
    wide_t buy_qty[u64_t];
    wide_t sell_qty[u64_t];
    wide_t gross[int];
    int live = 0;
    foreach (orders[handle]) begin
      szp_model_order order = orders[handle];
      u64_t key = entry_key(order.account, order.instrument);
      if (!order.live) continue;
      live++;
      if (!open_buy.exists(order.account)) begin
        open_buy[order.account]  = 0;
        open_sell[order.account] = 0;
      end
      if (!buy_qty.exists(key)) begin
        buy_qty[key]  = 0;
        sell_qty[key] = 0;
      end
      if (order.sell) begin
        open_sell[order.account] += reserved_notional(order);
        sell_qty[key] += reserved_quantity(order);
      end else begin
        open_buy[order.account] += reserved_notional(order);
        buy_qty[key] += reserved_quantity(order);
      end
      if (!coid_map[order.session].exists(
              order.coid
          ) || coid_map[order.session][order.coid] != handle) begin
        error($sformatf("%s: live handle %0d has no COID entry", where, handle));
      end
    end
    if (live != live_count)
      error($sformatf("%s: %0d live orders, count says %0d", where, live, live_count));
    foreach (accounts[account]) begin
      wide_t buy = open_buy.exists(account) ? open_buy[account] : 0;
      wide_t sell = open_sell.exists(account) ? open_sell[account] : 0;
      wide_t net = fill_notional.exists(account) ? fill_notional[account] : 0;
      if (notional_end.exists(account) && notional_end[account] != 0) net = notional_end[account];
      if (accounts[account].open_buy != buy || accounts[account].open_sell != sell) begin
        error($sformatf(
              "%s: account %0d reserved %0d/%0d, live orders sum to %0d/%0d",
              where,
              account,
              accounts[account].open_buy,
              accounts[account].open_sell,
              buy,
              sell
              ));
      end
      if (accounts[account].net != net) begin
        error(
            $sformatf(
            "%s: account %0d net %0d, fills sum to %0d", where, account, accounts[account].net, net
            ));
      end
      gross[account] = 0;
    end
    foreach (entries[key]) begin
      int account = int'(key >> 32);
      wide_t buy = buy_qty.exists(key) ? buy_qty[key] : 0;
      wide_t sell = sell_qty.exists(key) ? sell_qty[key] : 0;
      wide_t filled = fill_quantity.exists(key) ? fill_quantity[key] : 0;
      if (quantity_end.exists(key) && quantity_end[key] != 0) filled = quantity_end[key];
      if (entries[key].open_buy_qty != buy || entries[key].open_sell_qty != sell) begin
        error($sformatf(
              "%s: entry %0h open quantity %0d/%0d, live orders sum to %0d/%0d",
              where,
              key,
              entries[key].open_buy_qty,
              entries[key].open_sell_qty,
              buy,
              sell
              ));
      end
      if (entries[key].position != filled) begin
        error($sformatf(
              "%s: entry %0h position %0d, fills sum to %0d",
              where,
              key,
              entries[key].position,
              filled
              ));
      end
      if (!gross.exists(account)) gross[account] = 0;
      gross[account] += absolute(entries[key].net);
    end
    foreach (buy_qty[key]) begin
      if ((buy_qty[key] != 0 || sell_qty[key] != 0) && !entries.exists(key)) begin
        error($sformatf("%s: live orders on entry %0h, which is not allocated", where, key));
      end
    end
    foreach (fill_quantity[key]) begin
      if (fill_quantity[key] != 0 && !entries.exists(key)) begin
        error(
            $sformatf(
            "%s: fills of %0d on entry %0h, which is not allocated", where, fill_quantity[key], key
            ));
      end
    end
    foreach (accounts[account]) begin
      if (accounts[account].gross != GROSS_HIGH && accounts[account].gross != gross[account]) begin
        error($sformatf(
              "%s: account %0d gross %0d, entries sum to %0d",
              where,
              account,
              accounts[account].gross,
              gross[account]
              ));
      end
    end
  endfunction
endclass
