// Order table and execution lane testbench

module tb_order #(
    parameter int unsigned NUM_SESSIONS = 2,
    parameter int unsigned NUM_HANDLES = 8,
    parameter int unsigned DEFAULT_CYCLES = 40000
);
  import szp_pkg::*;
  import szp_order_pkg::order_readback_t;
  import szp_order_pkg::READBACK_ALLOCATED;
  import szp_order_pkg::READBACK_LIVE;
  import szp_order_pkg::READBACK_SELL;
  import szp_order_pkg::READBACK_REPLACE_PENDING;
  import szp_order_pkg::READBACK_CANCEL_PENDING;
  import order_model_pkg::*;

  localparam int unsigned RING = 64;
  localparam int unsigned RECENT = 48;

  typedef struct {
    bit used;
    int unsigned session;
    bit ord_valid;
    reason_e ord_reason;
    order_rec_t ord;
    bit rb_valid;
    int unsigned rb_handle;
    bit exe_valid;
    reason_e exe_reason;
    exec_rec_t exe;
    bit lookup_hit;
    int unsigned lookup_handle;
    int unsigned lookup_generation;
    reason_e other;
    bit position_full;
    reason_e verdict[4];
    bit risk_check;
    bit sell;
    logic [NOTIONAL_W-1:0] reserve_delta;
    logic [POSITION_W-1:0] qty_delta;
    bit d_apply;
    bit d_sell;
    bit d_fill;
    logic [NOTIONAL_W-1:0] d_release;
    logic [POSITION_W-1:0] d_release_qty;
    logic [QTY_W-1:0] d_fill_qty;
    logic [NOTIONAL_W-1:0] d_fill_notional;
    logic [HANDLE_W-1:0] ctx_handle;
    logic [GEN_W-1:0] ctx_generation;
    logic [ANOMALY_W-1:0] anomaly;
    bit delete_valid;
    int unsigned delete_session;
    logic [COID_W-1:0] delete_coid;
    int unsigned delete_handle;
    int unsigned delete_generation;
    bit accepted;
    bit rb_expected;
    order_readback_t rb_expect;
    bit rb_hit;
    order_readback_t rb_data;
    bit rb_seen;
  } slot_t;

  typedef struct {
    int unsigned handle;
    int unsigned generation;
  } entry_t;

  typedef struct {
    longint at;
    string key;
    int unsigned handle;
    int unsigned generation;
  } delete_t;

  typedef struct {
    int unsigned session;
    int unsigned handle;
    int unsigned generation;
    logic [COID_W-1:0] coid;
    logic [ACCOUNT_FIELD_W-1:0] account;
    logic [INSTRUMENT_ID_W-1:0] instrument;
    bit sell;
  } closed_t;

  logic clk;
  logic rst = 1'b1;
  logic init_busy;
  logic [ANOMALY_W-1:0] anomaly;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  szp_slot_if slot (.clk(clk));
  szp_lookup_if lookup (.clk(clk));
  szp_ledger_if ledger (.clk(clk));
  szp_verdict_if verdict (.clk(clk));
  szp_order_ctx_if ctx (.clk(clk));
  szp_hash_update_if hash_update (.clk(clk));
  szp_readback_if readback (.clk(clk));
  szp_exec_delta_if delta (.clk(clk));
  szp_order_exec_if link (.clk(clk));

  szp_order_table #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_HANDLES (NUM_HANDLES)
  ) dut_table (
      .clk        (clk),
      .rst        (rst),
      .slot       (slot),
      .lookup     (lookup),
      .ledger     (ledger),
      .link       (link),
      .verdict    (verdict),
      .ctx        (ctx),
      .hash_update(hash_update),
      .readback   (readback),
      .init_busy  (init_busy)
  );

  szp_exec #(
      .NUM_HANDLES(NUM_HANDLES)
  ) dut_exec (
      .clk    (clk),
      .rst    (rst),
      .slot   (slot),
      .lookup (lookup),
      .link   (link),
      .delta  (delta),
      .anomaly(anomaly)
  );

  order_model model;
  slot_t slots[RING];
  entry_t coid_table[string];
  entry_t pending_inserts[string];
  delete_t pending_deletes[$];
  int unsigned recent[MAX_SESSIONS][$];
  closed_t closed_list[$];

  longint cycle;
  longint traffic_start;
  longint next_order_slot[MAX_SESSIONS];
  longint next_exec_slot[MAX_SESSIONS];
  longint order_last[MAX_SESSIONS];
  longint exec_last[MAX_SESSIONS];
  logic [COID_W-1:0] last_request_coid[MAX_SESSIONS][$];
  int unsigned sequence_number;
  bit traffic;
  bit readback_sweep;
  int unsigned sweep_handle;
  int errors;
  int checks;
  string name;
  int unsigned cycles;
  int unsigned reset_at;
  int unsigned gap_percent;
  int unsigned quiet_percent;
  int unsigned churn_percent;
  int unsigned pool;
  int unsigned other_percent;
  logic [COID_W-1:0] last_new_coid[MAX_SESSIONS];

  // Coverage counters
  int accepted_count[4];
  int reason_count[int];
  int anomaly_count[ANOMALY_W];
  int reused_handles;
  int same_slot_fill_replace;
  int pending_fill;
  int accepted_candidate;
  int answer_early;
  int race_rejects;
  int capacity_rejects;
  int closes;
  int inflight_targets;
  int stale_reports;
  int aliased_reports;
  int answer_closes;
  int chained_reports;
  longint last_report_slot[int];
  int readbacks;

  // Report one mismatch
  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic slot_t empty_slot();
    slot_t x;
    x.used = 0;
    x.session = 0;
    x.ord_valid = 0;
    x.ord_reason = REASON_NONE;
    x.ord = '0;
    x.rb_valid = 0;
    x.rb_handle = 0;
    x.exe_valid = 0;
    x.exe_reason = REASON_NONE;
    x.exe = '0;
    x.lookup_hit = 0;
    x.lookup_handle = 0;
    x.lookup_generation = 0;
    x.other = REASON_NONE;
    x.position_full = 0;
    foreach (x.verdict[k]) x.verdict[k] = REASON_NONE;
    x.risk_check = 0;
    x.sell = 0;
    x.reserve_delta = '0;
    x.qty_delta = '0;
    x.d_apply = 0;
    x.d_sell = 0;
    x.d_fill = 0;
    x.d_release = '0;
    x.d_release_qty = '0;
    x.d_fill_qty = '0;
    x.d_fill_notional = '0;
    x.ctx_handle = '0;
    x.ctx_generation = '0;
    x.anomaly = '0;
    x.delete_valid = 0;
    x.delete_session = 0;
    x.delete_coid = '0;
    x.delete_handle = 0;
    x.delete_generation = 0;
    x.accepted = 0;
    x.rb_expected = 0;
    x.rb_expect = '0;
    x.rb_hit = 0;
    x.rb_data = '0;
    x.rb_seen = 0;
    return x;
  endfunction

  function automatic int unsigned ring(longint at);
    return int'(((at % longint'(RING)) + longint'(RING)) % longint'(RING));
  endfunction

  function automatic reason_e lower(reason_e a, reason_e b);
    if (a == REASON_NONE) return b;
    if (b == REASON_NONE) return a;
    return (a < b) ? a : b;
  endfunction

  // Clear every record in flight
  task automatic clear_all();
    foreach (slots[i]) slots[i] = empty_slot();
    coid_table.delete();
    pending_inserts.delete();
    pending_deletes.delete();
    for (int s = 0; s < MAX_SESSIONS; s++) begin
      recent[s].delete();
      last_request_coid[s].delete();
      last_new_coid[s]   = '0;
      next_order_slot[s] = 0;
      next_exec_slot[s]  = 0;
    end
    closed_list.delete();
    last_report_slot.delete();
    model.reset();
  endtask

  // Next slot of a session at or after a cycle
  function automatic longint slot_after(int unsigned session, longint earliest);
    longint at;
    at = earliest;
    while (at % longint'(NUM_SESSIONS) != longint'(session)) at++;
    return at;
  endfunction

  // Spacing between records of one stream, back to back most of the time
  function automatic longint next_gap();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 100 - gap_percent) return 0;
    if (pick < 100 - gap_percent / 3) return longint'($urandom_range(10, 1));
    return longint'($urandom_range(60, 10));
  endfunction

  function automatic logic [COID_W-1:0] pool_coid(logic [7:0] session);
    return {8'hC0, session, 16'h0, 32'($urandom_range(pool - 1))};
  endfunction

  function automatic logic [PRICE_W-1:0] random_price();
    int unsigned pick;
    logic [PRICE_W-1:0] value;
    pick = $urandom_range(99);
    if (pick < 70) value = PRICE_W'($urandom_range(1000000, 1));
    else if (pick < 80) value = {$urandom(), $urandom()};
    else if (pick < 85) value = '0;
    else if (pick < 90) value = 64'h8000_0000_0000_0000;
    else value = PRICE_W'($urandom_range(100, 1));
    if ($urandom_range(3) == 0) value = ~value + 1'b1;
    return value;
  endfunction

  function automatic logic [QTY_W-1:0] random_quantity();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 60) return QTY_W'($urandom_range(200, 1));
    if (pick < 85) return QTY_W'($urandom_range(10, 1));
    if (pick < 95) return $urandom();
    return '1;
  endfunction

  // Pick a live order of the session
  function automatic int pick_live(int unsigned session);
    for (int tries = 0; tries < 4 && recent[session].size() > 0; tries++) begin
      int unsigned index;
      int unsigned handle;
      index  = $urandom_range(recent[session].size() - 1);
      handle = recent[session][index];
      if (model.orders[handle].live && model.orders[handle].session == session) return handle;
      recent[session].delete(index);
    end
    return -1;
  endfunction

  // Build an order record for a session
  function automatic order_rec_t make_order(int unsigned session, int target, bit same_target);
    order_rec_t r;
    int unsigned pick;
    order_t o;
    r = '0;
    r.session = 8'(session);
    r.seq_num = sequence_number++;
    r.account = 16'($urandom_range(4, 1));
    r.instrument = 32'(100 + $urandom_range(3));
    r.side = ($urandom_range(1) == 1) ? SIDE_SELL : SIDE_BUY;
    if ($urandom_range(49) == 0) r.side = 8'($urandom_range(255, 2));
    r.coid = pool_coid(8'(session));
    r.quantity = random_quantity();
    r.price = random_price();
    r.msg_type = TYPE_NEW;
    pick = $urandom_range(99);
    if ($urandom_range(99) < churn_percent) pick = 0;
    if (pick < 40 && $urandom_range(9) == 0) r.coid = last_new_coid[session];
    if (same_target && target >= 0) pick = 40 + $urandom_range(40);
    else if (pick >= 40 && pick < 93) target = pick_live(session);
    if (pick >= 40 && pick < 93 && target >= 0) begin
      o = model.orders[target];
      r.coid = o.coid;
      r.account = o.account;
      r.instrument = o.instrument;
      r.side = o.sell ? SIDE_SELL : SIDE_BUY;
      if ($urandom_range(19) == 0) r.account = r.account + 1'b1;
      if ($urandom_range(29) == 0) r.side = o.sell ? SIDE_BUY : SIDE_SELL;
      if (pick < 72) begin
        r.msg_type = TYPE_REPLACE;
        case ($urandom_range(
            5
        ))
          0, 1: r.quantity = QTY_W'(o.quantity + $urandom_range(100, 1));
          2: r.quantity = QTY_W'(o.filled + $urandom_range(50, 1));
          3: r.quantity = QTY_W'(o.filled);
          4: r.quantity = QTY_W'($urandom_range(200, 1));
          default: r.quantity = random_quantity();
        endcase
        if ($urandom_range(2) == 0) r.price = o.magnitude;
      end else begin
        r.msg_type = TYPE_CANCEL;
      end
    end else if (pick >= 93) begin
      r.msg_type = ($urandom_range(1) == 1) ? TYPE_CANCEL : TYPE_REPLACE;
      if ($urandom_range(1) == 0) r.coid = last_new_coid[session];
    end
    return r;
  endfunction

  // Build an execution report for a session
  function automatic exec_rec_t make_report(int unsigned session, output int target);
    exec_rec_t r;
    int unsigned pick;
    int handle;
    order_t o;
    r = '0;
    r.session = 8'(session);
    r.seq_num = sequence_number++;
    r.last_price = random_price();
    r.last_qty = QTY_W'($urandom_range(100, 1));
    r.msg_type = EXEC_FILL;
    target = -1;
    pick = $urandom_range(99);
    if ($urandom_range(99) < churn_percent) pick = 50;
    handle = -1;
    if (pick < 20) begin
      // Race a recent order record of the session
      handle = (last_request_coid[session].size() > 0) ?
          model.find(session, last_request_coid[session][
                     $urandom_range(last_request_coid[session].size()-1)]) : -1;
      if (handle < 0) handle = pick_live(session);
    end else if (pick < 70) begin
      handle = pick_live(session);
    end
    if (handle >= 0) begin
      int unsigned kind;
      o = model.orders[handle];
      target = handle;
      r.handle = HANDLE_W'(handle);
      r.generation = GEN_W'(o.generation);
      r.coid = o.coid;
      r.account = o.account;
      r.instrument = o.instrument;
      r.side = o.sell ? SIDE_SELL : SIDE_BUY;
      kind = $urandom_range(19);
      if (pick < 20 && kind > 7 && kind < 12) kind = 12 + $urandom_range(7);
      if ($urandom_range(99) < churn_percent) kind = 8;
      case (kind)
        0, 1, 2, 3, 4, 5, 6, 7: begin
          r.msg_type = ($urandom_range(1) == 1) ? EXEC_FILL : EXEC_PARTIAL_FILL;
          case ($urandom_range(
              6
          ))
            0, 1: r.last_qty = QTY_W'(leaves(o.quantity, o.filled));
            2: r.last_qty = QTY_W'(leaves(o.quantity, o.filled) + $urandom_range(20, 1));
            3: r.last_qty = '0;
            default: r.last_qty = QTY_W'($urandom_range(1, leaves(o.quantity, o.filled) + 1));
          endcase
        end
        8, 9: r.msg_type = EXEC_CANCELLED;
        10: r.msg_type = EXEC_REJECTED;
        11: r.msg_type = EXEC_ACK;
        12, 13, 14: r.msg_type = EXEC_REPLACED;
        15, 16: r.msg_type = EXEC_REPLACE_REJECTED;
        default: r.msg_type = EXEC_CANCEL_REJECTED;
      endcase
    end else if (pick < 85 && closed_list.size() > 0) begin
      // Report on an order that has ended, sometimes with an aliasing generation
      closed_t c;
      c = closed_list[$urandom_range(closed_list.size()-1)];
      r.handle = HANDLE_W'(c.handle);
      r.generation = GEN_W'(c.generation);
      if ($urandom_range(3) == 0) r.generation = GEN_W'(model.orders[c.handle].generation);
      r.coid = c.coid;
      r.account = c.account;
      r.instrument = c.instrument;
      r.side = c.sell ? SIDE_SELL : SIDE_BUY;
      r.msg_type = $urandom_range(2) != 0 ? EXEC_FILL : EXEC_CANCELLED;
    end else begin
      r.handle = HANDLE_W'($urandom_range(NUM_HANDLES + 1));
      r.generation = GEN_W'($urandom_range(3));
      r.coid = pool_coid(8'(session));
      r.account = 16'($urandom_range(4, 1));
      r.instrument = 32'(100 + $urandom_range(3));
      r.side = ($urandom_range(1) == 1) ? SIDE_SELL : SIDE_BUY;
      r.msg_type = 8'(EXEC_ACK + $urandom_range(7));
    end
    return r;
  endfunction

  // Expected readback of one handle from the model
  function automatic order_readback_t expect_readback(int unsigned handle);
    order_readback_t data;
    order_t o;
    logic [NOTIONAL_W-1:0] r;
    o = model.orders[handle];
    data = '0;
    if (!o.allocated) return data;
    data.flags[READBACK_ALLOCATED] = 1'b1;
    data.flags[READBACK_LIVE] = o.live;
    data.flags[READBACK_SELL] = o.sell;
    data.flags[READBACK_REPLACE_PENDING] = o.live && o.replace_pending;
    data.flags[READBACK_CANCEL_PENDING] = o.live && o.cancel_pending;
    data.generation = GEN_W'(o.generation);
    data.session = 8'(o.session);
    data.account = o.account;
    data.instrument = o.instrument;
    data.coid = o.coid;
    data.current_terms = '{quantity: QTY_W'(o.quantity), magnitude: o.magnitude};
    data.pending_terms = '{quantity: QTY_W'(o.new_quantity), magnitude: o.new_magnitude};
    data.filled = (o.filled > QTY_MAX) ? '1 : QTY_W'(o.filled);
    r = NOTIONAL_W'(model.reserved(o));
    data.reserved = r;
    data.reserved_qty = QTY_W'(model.reserved_qty(o));
    return data;
  endfunction

  // Compare a readback response; pending terms only matter while a replace is pending
  function automatic void check_readback(slot_t x);
    order_readback_t got;
    order_readback_t want;
    got  = x.rb_data;
    want = x.rb_expect;
    if (!x.rb_seen) begin
      fail($sformatf("no readback response for handle %0d", x.rb_handle));
      return;
    end
    if (x.rb_hit != (x.rb_handle < NUM_HANDLES)) begin
      fail($sformatf("readback hit %0d for handle %0d", x.rb_hit, x.rb_handle));
    end
    if (x.rb_handle >= NUM_HANDLES) return;
    if (!want.flags[READBACK_ALLOCATED]) begin
      if (got.flags[READBACK_ALLOCATED]) fail($sformatf("handle %0d allocated", x.rb_handle));
      return;
    end
    if (!want.flags[READBACK_REPLACE_PENDING]) begin
      got.pending_terms  = '0;
      want.pending_terms = '0;
    end
    checks++;
    if (got != want) begin
      fail($sformatf(
           {
             "readback of handle %0d: got flags %b gen %0d c %0d R %0d Q %0d,",
             " want flags %b gen %0d c %0d R %0d Q %0d"
           },
           x.rb_handle,
           got.flags,
           got.generation,
           got.filled,
           got.reserved,
           got.reserved_qty,
           want.flags,
           want.generation,
           want.filled,
           want.reserved,
           want.reserved_qty
           ));
    end
  endfunction

  // Check the execution lane of a slot at its L
  task automatic check_exec(longint at, slot_t x);
    exec_expect_t e;
    if (!x.exe_valid) begin
      if (x.d_apply || x.anomaly != '0 || x.delete_valid) fail("lane activity without a report");
      return;
    end
    e = model.exec(x.session, x.exe, x.exe_reason != REASON_NONE, x.position_full, at);
    checks++;
    if (x.d_apply != e.apply)
      fail($sformatf("slot %0d apply %0d, want %0d", at, x.d_apply, e.apply));
    if (e.apply) begin
      if (x.d_sell != e.sell) fail($sformatf("slot %0d sell %0d, want %0d", at, x.d_sell, e.sell));
      if (x.d_fill != e.fill) fail($sformatf("slot %0d fill %0d, want %0d", at, x.d_fill, e.fill));
      if (e.fill && x.d_fill_qty != QTY_W'(e.fill_qty)) fail($sformatf("slot %0d fill qty", at));
      if (e.fill && x.d_fill_notional != e.fill_notional[NOTIONAL_W-1:0]) begin
        fail($sformatf(
             "slot %0d fill notional %0d, want %0d", at, x.d_fill_notional, e.fill_notional));
      end
      if (x.d_release != e.release_notional[NOTIONAL_W-1:0]) begin
        fail($sformatf(
             "slot %0d type %h handle %0d release %0d, want %0d",
             at,
             x.exe.msg_type,
             x.exe.handle,
             x.d_release,
             e.release_notional
             ));
      end
      if (x.d_release_qty != POSITION_W'(e.release_qty)) begin
        fail($sformatf("slot %0d release qty %0d, want %0d", at, x.d_release_qty, e.release_qty));
      end
    end
    if (x.anomaly != e.anomaly) begin
      fail($sformatf(
           "slot %0d type %h handle %0d gen %0d anomaly %b, want %b",
           at,
           x.exe.msg_type,
           x.exe.handle,
           x.exe.generation,
           x.anomaly,
           e.anomaly
           ));
    end
    for (int b = 0; b < ANOMALY_W; b++) if (e.anomaly[b]) anomaly_count[b]++;
    if (x.delete_valid != e.closed) begin
      fail($sformatf("slot %0d delete %0d, want %0d", at, x.delete_valid, e.closed));
    end else if (e.closed) begin
      closes++;
      if (x.exe.msg_type == EXEC_REPLACED || x.exe.msg_type == EXEC_REPLACE_REJECTED) begin
        answer_closes++;
      end
      if (x.delete_handle != e.handle || x.delete_generation != e.generation
          || x.delete_session != e.session || x.delete_coid != e.coid) begin
        fail($sformatf(
             "slot %0d delete of handle %0d gen %0d, want %0d gen %0d",
             at,
             x.delete_handle,
             x.delete_generation,
             e.handle,
             e.generation
             ));
      end
      closed_list.push_back('{session: e.session, handle: e.handle, generation: e.generation,
                            coid: e.coid, account: model.orders[e.handle].account,
                            instrument: model.orders[e.handle].instrument,
                            sell: model.orders[e.handle].sell});
      if (closed_list.size() > 64) void'(closed_list.pop_front());
    end
  endtask

  // Check the order lane of a slot at its L and apply an accepted order
  task automatic check_order(longint at, slot_t x, logic [1:0] combination);
    order_expect_t d;
    reason_e want;
    bit race;
    int unsigned handle;
    int unsigned generation;
    order_t o;

    if (!x.ord_valid) return;
    if (x.ord_reason != REASON_NONE) begin
      for (int k = 0; k < 4; k++) begin
        if (x.verdict[k] != REASON_NONE) fail("verdict on a record that failed framing");
      end
      return;
    end

    // A report of the session for the order in the next slots races a replace
    race = 1'b0;
    if (NUM_SESSIONS < 4 && model.find(x.session, x.ord.coid) >= 0) begin
      o = model.orders[model.find(x.session, x.ord.coid)];
      for (int k = 1; k <= int'(RACE_SLOTS); k++) begin
        slot_t y;
        y = slots[ring(at+longint'(k))];
        if (y.used && y.exe_valid && y.exe_reason == REASON_NONE && y.session == x.session
            && y.exe.handle == HANDLE_W'(model.find(
            x.session
            ,
            x.ord.coid
            )) && y.exe.generation == GEN_W'(o.generation)) begin
          race = 1'b1;
        end
      end
    end

    d = model.decide(x.session, x.ord, at, race);
    if (d.target >= 0 && model.orders[d.target].created > at) inflight_targets++;
    want = d.reason;
    if (want == REASON_NONE && d.capacity) want = REASON_CAPACITY_ORDERS;
    checks++;
    if (x.verdict[combination] != want) begin
      fail($sformatf(
           "slot %0d type %h coid %h verdict %0d, want %0d",
           at,
           x.ord.msg_type,
           x.ord.coid,
           x.verdict[combination],
           want
           ));
    end
    for (int k = 0; k < 4; k++) begin
      if (x.verdict[k] != d.reason && !(d.reason == REASON_NONE
          && x.verdict[k] == REASON_CAPACITY_ORDERS)) begin
        fail($sformatf("slot %0d verdict %0d for combination %0d", at, x.verdict[k], k));
      end
    end
    reason_count[int'(want)]++;
    if (want == REASON_CAPACITY_ORDERS) capacity_rejects++;
    if (race && d.reason == REASON_REPLACE_PENDING) race_rejects++;

    if (d.reason == REASON_NONE) begin
      if (x.risk_check != d.risk_check || x.sell != d.sell
          || x.reserve_delta != d.reserve_delta[NOTIONAL_W-1:0]
          || x.qty_delta != POSITION_W'(d.qty_delta)) begin
        fail($sformatf(
             "slot %0d type %h N %0d D %0d risk %0d, want N %0d D %0d risk %0d",
             at,
             x.ord.msg_type,
             x.reserve_delta,
             x.qty_delta,
             x.risk_check,
             d.reserve_delta,
             d.qty_delta,
             d.risk_check
             ));
      end
    end

    // Cancels and replaces name the live order they matched, accepted or not
    if (x.ord.msg_type == TYPE_CANCEL || x.ord.msg_type == TYPE_REPLACE) begin
      handle = (d.target >= 0) ? 32'(d.target) : 0;
      generation = (d.target >= 0) ? model.orders[d.target].generation : 0;
      if (x.ctx_handle != HANDLE_W'(handle) || x.ctx_generation != GEN_W'(generation)) begin
        fail($sformatf(
             "slot %0d names handle %0d gen %0d, want %0d gen %0d",
             at,
             x.ctx_handle,
             x.ctx_generation,
             handle,
             generation
             ));
      end
    end

    if (x.accepted) begin
      if (x.ord.msg_type == TYPE_NEW && model.fresh_next >= NUM_HANDLES) reused_handles++;
      if (x.ord.msg_type == TYPE_REPLACE && x.exe_valid && x.exe.coid == x.ord.coid
          && (x.exe.msg_type == EXEC_FILL || x.exe.msg_type == EXEC_PARTIAL_FILL)) begin
        same_slot_fill_replace++;
      end
      model.accept(x.session, x.ord, at, handle, generation);
      if (x.ctx_handle != HANDLE_W'(handle) || x.ctx_generation != GEN_W'(generation)) begin
        fail($sformatf(
             "slot %0d decided handle %0d gen %0d, want %0d gen %0d",
             at,
             x.ctx_handle,
             x.ctx_generation,
             handle,
             generation
             ));
      end
      if (x.ord.msg_type == TYPE_NEW) begin
        pending_inserts[order_model::key(x.session, x.ord.coid)] = '{handle: handle,
                                                                     generation: generation};
        recent[x.session].push_back(handle);
        if (recent[x.session].size() > RECENT) void'(recent[x.session].pop_front());
        accepted_count[0]++;
      end else if (x.ord.msg_type == TYPE_CANCEL) begin
        accepted_count[1]++;
      end else begin
        accepted_count[2]++;
      end
    end
  endtask

  // Note corner cases of the execution lane before it is applied
  task automatic note_exec(longint at, slot_t x);
    int handle;
    order_t o;
    if (!x.exe_valid || x.exe_reason != REASON_NONE || 32'(x.exe.handle) >= NUM_HANDLES) return;
    handle = int'(x.exe.handle);
    o = model.orders[handle];
    if (o.allocated && o.coid != x.exe.coid && x.exe.generation == GEN_W'(o.generation)) begin
      aliased_reports++;
    end
    if (o.allocated && x.exe.generation != GEN_W'(o.generation)
        && ((o.generation - 32'(x.exe.generation)) % 256) < 128) begin
      stale_reports++;
    end
    if (!o.live || o.generation != 32'(x.exe.generation) || o.coid != x.exe.coid) return;
    if (last_report_slot.exists(handle) && at - last_report_slot[handle] <= 10) chained_reports++;
    last_report_slot[handle] = at;
    if (o.replace_pending && (x.exe.msg_type == EXEC_FILL || x.exe.msg_type == EXEC_PARTIAL_FILL))
    begin
      pending_fill++;
      if (at - o.replace_slot >= 4 && at - o.replace_slot <= 7) accepted_candidate++;
    end
    if (o.replace_pending && at - o.replace_slot < longint'(ANSWER_GAP)
        && (x.exe.msg_type == EXEC_REPLACED || x.exe.msg_type == EXEC_REPLACE_REJECTED)) begin
      answer_early++;
    end
  endtask

  // Drive the inputs of one cycle
  task automatic drive(longint at);
    slot_t x;
    slot_t s3;
    slot_t s9;
    slot_t s10;
    reason_e final_reason;
    bit accept;
    logic [1:0] combination;

    // Slot at L: decide it from the verdict of stage 9
    s10 = slots[ring(at-10)];
    accept = 1'b0;
    final_reason = REASON_NONE;
    combination = {
      slots[ring(at-12)].used && slots[ring(at-12)].accepted,
      slots[ring(at-11)].used && slots[ring(at-11)].accepted
    };
    if (s10.used && s10.ord_valid) begin
      final_reason = s10.ord_reason != REASON_NONE ? s10.ord_reason :
          lower(s10.verdict[combination], s10.other);
      accept = final_reason == REASON_NONE;
    end
    slots[ring(at-10)].accepted = accept;
    ledger.slot_valid = s10.used;
    ledger.session = SESSION_W'(s10.session);
    ledger.ord_valid = s10.used && s10.ord_valid;
    ledger.ord_accept = accept;
    ledger.ord_reason = final_reason;
    ledger.exe_valid = s10.used && s10.exe_valid;

    // Model at L: report first, then order
    if (s10.used) begin
      note_exec(at - 10, s10);
      check_exec(at - 10, slots[ring(at-10)]);
      check_order(at - 10, slots[ring(at-10)], combination);
      if (s10.rb_valid) begin
        slots[ring(at-10)].rb_expected = 1'b1;
        slots[ring(at-10)].rb_expect = s10.rb_handle < NUM_HANDLES ?
            expect_readback(s10.rb_handle) : '0;
      end
    end

    // Lookup result of stage 3 and capacity input of stage 9
    s3 = slots[ring(at-3)];
    lookup.ord_instr_hit = 1'b0;
    lookup.ord_instr_index = '0;
    lookup.ord_coid_hit = s3.used && s3.lookup_hit;
    lookup.ord_coid_handle = HANDLE_W'(s3.lookup_handle);
    lookup.ord_coid_generation = GEN_W'(s3.lookup_generation);
    lookup.ord_ai_hit = 1'b0;
    lookup.ord_ai_index = '0;
    lookup.exe_ai_hit = 1'b0;
    lookup.exe_ai_index = '0;
    lookup.ord_reason = {4{REASON_NONE}};
    s9 = slots[ring(at-9)];
    lookup.exe_position_full = s9.used && s9.position_full;
    lookup.ord_ai_write_valid = 1'b0;
    lookup.ord_ai_write_index = '0;
    lookup.exe_ai_write_valid = 1'b0;
    lookup.exe_ai_write_index = '0;

    // New slot
    x = empty_slot();
    x.session = int'(at % longint'(NUM_SESSIONS));
    if (traffic || readback_sweep) x.used = 1'b1;
    if (traffic) begin
      int target;
      int unsigned s;
      s = x.session;
      x.other = REASON_NONE;
      if (at >= next_exec_slot[s] && $urandom_range(99) < quiet_percent) begin
        exec_last[s] = exec_last[s] + 6 + next_gap();
        next_exec_slot[s] = slot_after(s, exec_last[s] + 1);
      end
      if (at >= next_exec_slot[s]) begin
        x.exe_valid = 1'b1;
        x.exe = make_report(s, target);
        if ($urandom_range(39) == 0) x.exe_reason = REASON_SEQUENCE;
        if ($urandom_range(29) == 0) x.position_full = 1'b1;
        exec_last[s] = exec_last[s] + 6 + next_gap();
        next_exec_slot[s] = slot_after(s, exec_last[s] + 1);
      end else begin
        target = -1;
      end
      if (at >= next_order_slot[s]) begin
        x.ord_valid = 1'b1;
        x.ord = make_order(s, target, x.exe_valid && $urandom_range(2) == 0 &&
                           $urandom_range(99) >= churn_percent);
        if ($urandom_range(49) == 0) x.ord_reason = REASON_MALFORMED_LENGTH;
        if ($urandom_range(99) < other_percent) begin
          x.other =
              reason_e'(($urandom_range(1) == 0) ? REASON_UNKNOWN_ACCOUNT : REASON_OPEN_BUY_LIMIT);
        end
        if ((x.ord.msg_type != TYPE_CANCEL)
            && (x.ord.quantity == '0 || (x.ord.side != SIDE_BUY && x.ord.side != SIDE_SELL))) begin
          x.other = REASON_BAD_FIELD;
        end
        if (x.ord.msg_type == TYPE_NEW) last_new_coid[s] = x.ord.coid;
        if (x.ord.msg_type == TYPE_REPLACE || x.ord.msg_type == TYPE_CANCEL) begin
          last_request_coid[s].push_back(x.ord.coid);
          if (last_request_coid[s].size() > 2) void'(last_request_coid[s].pop_front());
        end
        order_last[s] = order_last[s] + 6 + next_gap();
        next_order_slot[s] = slot_after(s, order_last[s] + 1);
      end else if ($urandom_range(24) == 0) begin
        x.rb_valid  = 1'b1;
        x.rb_handle = $urandom_range(NUM_HANDLES);
      end
    end else if (readback_sweep && sweep_handle < NUM_HANDLES) begin
      x.rb_valid  = 1'b1;
      x.rb_handle = sweep_handle++;
    end

    // Look the key up as the lookup unit would at S; an insert at this L may be seen or not
    if ($urandom_range(1) == 0) begin
      foreach (pending_inserts[k]) coid_table[k] = pending_inserts[k];
      pending_inserts.delete();
    end
    if (x.ord_valid) begin
      string k;
      k = order_model::key(x.session, x.ord.coid);
      if (coid_table.exists(k)) begin
        x.lookup_hit = 1'b1;
        x.lookup_handle = coid_table[k].handle;
        x.lookup_generation = coid_table[k].generation;
      end
    end
    slots[ring(at)] = x;

    slot.slot_valid = x.used;
    slot.session = SESSION_W'(x.session);
    slot.ord_valid = x.ord_valid;
    slot.ord = x.ord;
    slot.ord_reason = x.ord_reason;
    slot.ord_launch = '0;
    slot.ord_epoch = '0;
    slot.exe_valid = x.exe_valid;
    slot.exe = x.exe;
    slot.exe_reason = x.exe_reason;
    slot.exe_launch = '0;
    slot.rb_valid = x.rb_valid;
    slot.rb_table = readback.TABLE_ORDER_STATE;
    slot.rb_index = x.rb_handle;
    slot.rb_key = '0;
  endtask

  // Sample the outputs of one cycle
  task automatic sample (longint at);
    slots[ring(at-9)].verdict = '{verdict.reason[0], verdict.reason[1], verdict.reason[2],
                                  verdict.reason[3]};
    slots[ring(at-8)].risk_check = ctx.risk_check;
    slots[ring(at-8)].sell = ctx.sell;
    slots[ring(at-8)].reserve_delta = ctx.reserve_delta;
    slots[ring(at-8)].qty_delta = ctx.qty_delta;
    slots[ring(at-8)].d_apply = delta.apply;
    slots[ring(at-8)].d_sell = delta.sell;
    slots[ring(at-8)].d_fill = delta.fill;
    slots[ring(at-8)].d_release = delta.release_notional;
    slots[ring(at-8)].d_release_qty = delta.release_qty;
    slots[ring(at-8)].d_fill_qty = delta.fill_qty;
    slots[ring(at-8)].d_fill_notional = delta.fill_notional;
    slots[ring(at-10)].ctx_handle = ctx.handle;
    slots[ring(at-10)].ctx_generation = ctx.generation;
    slots[ring(at-10)].anomaly = anomaly;
    slots[ring(at-10)].delete_valid = hash_update.coid_delete_valid;
    slots[ring(at-10)].delete_session = int'(hash_update.coid_delete_session);
    slots[ring(at-10)].delete_coid = hash_update.coid_delete_coid;
    slots[ring(at-10)].delete_handle = int'(hash_update.coid_delete_handle);
    slots[ring(at-10)].delete_generation = int'(hash_update.coid_delete_generation);
    if (readback.resp_valid) begin
      slot_t x;
      x = slots[ring(at-11)];
      x.rb_seen = 1'b1;
      x.rb_hit = readback.resp_hit;
      x.rb_data = readback.resp_data;
      if (!x.used || !x.rb_valid) fail("readback response without a request");
      else begin
        readbacks++;
        check_readback(x);
      end
    end else if (slots[ring(at-11)].used && slots[ring(at-11)].rb_valid) begin
      fail("readback request without a response");
    end

    // Client order ID table: deletes after a delay, inserts visible from the next slot
    if (hash_update.coid_delete_valid) begin
      pending_deletes.push_back('{at: at + longint'($urandom_range(24)),
                                key:
                                order_model::key
                                (
                                    32'(
                                    hash_update.coid_delete_session
                                    ),
                                    hash_update.coid_delete_coid
                                ),
                                handle: 32'(hash_update.coid_delete_handle),
                                generation: 32'(hash_update.coid_delete_generation)});
    end
  endtask

  task automatic update_table(longint at);
    foreach (pending_inserts[k]) coid_table[k] = pending_inserts[k];
    pending_inserts.delete();
    for (int i = pending_deletes.size() - 1; i >= 0; i--) begin
      if (pending_deletes[i].at <= at) begin
        delete_t d;
        d = pending_deletes[i];
        if (coid_table.exists(
                d.key
            ) && coid_table[d.key].handle == d.handle &&
                coid_table[d.key].generation == d.generation) begin
          coid_table.delete(d.key);
        end
        pending_deletes.delete(i);
      end
    end
  endtask

  // Reset and wait for the sweep
  task automatic reset_dut(int unsigned hold);
    int unsigned busy_cycles;
    @(negedge clk);
    rst = 1'b1;
    traffic = 1'b0;
    slot.slot_valid = 1'b0;
    slot.ord_valid = 1'b0;
    slot.exe_valid = 1'b0;
    slot.rb_valid = 1'b0;
    ledger.ord_accept = 1'b0;
    repeat (hold) @(negedge clk);
    clear_all();
    rst = 1'b0;
    busy_cycles = 0;
    while (init_busy) begin
      busy_cycles++;
      @(negedge clk);
    end
    if (busy_cycles != NUM_HANDLES) begin
      fail($sformatf("sweep took %0d cycles, want %0d", busy_cycles, NUM_HANDLES));
    end
    $display("reset: sweep of %0d cycles done at cycle %0d", busy_cycles, cycle);
  endtask

  initial begin
    cycle = 0;
    forever @(posedge clk) cycle = cycle + 1;
  end

  initial begin
    int unsigned seed;
    longint end_cycle;
    if (!$value$plusargs("test=%s", name)) name = "order_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = DEFAULT_CYCLES;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = cycles / 2;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 40;
    if (!$value$plusargs("quiet=%d", quiet_percent)) quiet_percent = 0;
    if (!$value$plusargs("churn=%d", churn_percent)) churn_percent = 0;
    if (!$value$plusargs("pool=%d", pool)) pool = 12;
    if (!$value$plusargs("other=%d", other_percent)) other_percent = 15;
    void'($urandom(seed));
    $display("%s: %0d sessions, %0d handles, %0d cycles, seed %0d", name, NUM_SESSIONS,
             NUM_HANDLES, cycles, seed);
    model = new(NUM_HANDLES);
    errors = 0;
    checks = 0;
    sequence_number = 0;
    traffic = 1'b0;
    readback_sweep = 1'b0;
    slot.slot_valid = 1'b0;
    slot.ord_valid = 1'b0;
    slot.exe_valid = 1'b0;
    slot.rb_valid = 1'b0;
    ledger.ord_accept = 1'b0;
    ledger.slot_valid = 1'b0;

    // Two traffic phases split by a reset in mid-traffic
    for (int phase = 0; phase < 2; phase++) begin
      reset_dut(phase == 0 ? 4 : 3);
      traffic_start = cycle;
      traffic = 1'b1;
      for (int s = 0; s < int'(NUM_SESSIONS); s++) begin
        order_last[s] = cycle - 1 + longint'($urandom_range(NUM_SESSIONS - 1));
        exec_last[s]  = cycle - 1 + longint'($urandom_range(NUM_SESSIONS - 1));
        if (s == int'(cycle % longint'(NUM_SESSIONS))) begin
          order_last[s] = cycle - 1;
          exec_last[s]  = cycle - 1;
        end
        next_order_slot[s] = slot_after(s, order_last[s] + 1);
        next_exec_slot[s]  = slot_after(s, exec_last[s] + 1);
      end
      end_cycle = cycle + ((phase == 0) ? longint'(reset_at)
          : longint'(cycles) - longint'(reset_at));
      while (cycle < end_cycle) begin
        sample (cycle);
        update_table(cycle);
        drive(cycle);
        if ((cycle - traffic_start) % 10000 == 0) begin
          $display("progress: phase %0d cycle %0d, %0d checks, %0d errors", phase, cycle, checks,
                   errors);
        end
        @(negedge clk);
      end
      if (phase == 0) $display("reset in mid-traffic at cycle %0d", cycle);
    end

    // Drain, then read every handle back
    traffic = 1'b0;
    repeat (16) begin
      sample (cycle);
      update_table(cycle);
      drive(cycle);
      @(negedge clk);
    end
    readback_sweep = 1'b1;
    sweep_handle   = 0;
    while (sweep_handle < NUM_HANDLES) begin
      sample (cycle);
      update_table(cycle);
      drive(cycle);
      @(negedge clk);
    end
    readback_sweep = 1'b0;
    repeat (16) begin
      sample (cycle);
      update_table(cycle);
      drive(cycle);
      @(negedge clk);
    end

    // Corner cases must have happened
    $display("accepted: %0d new, %0d cancel, %0d replace; %0d handles reused, %0d closes",
             accepted_count[0], accepted_count[1], accepted_count[2], reused_handles, closes);
    $display({"anomalies: unknown %0d late %0d overfill %0d unattributed %0d unexpected %0d",
              " full %0d malformed %0d"}, anomaly_count[ANOMALY_UNKNOWN],
               anomaly_count[ANOMALY_LATE_FILL], anomaly_count[ANOMALY_OVERFILL],
               anomaly_count[ANOMALY_UNATTRIBUTED], anomaly_count[ANOMALY_UNEXPECTED],
               anomaly_count[ANOMALY_POSITION_FULL], anomaly_count[ANOMALY_MALFORMED]);
    $display(
        "reports: %0d stale after reuse, %0d with an aliasing generation, %0d answers that close",
        stale_reports, aliased_reports, answer_closes);
    $display("in flight: %0d records on orders created in flight, %0d reports chained on one order",
             inflight_targets, chained_reports);
    $display({"races: same-slot fill and replace %0d, fill with replace pending %0d,",
              " four to seven slots behind %0d, early answers %0d, replace race rejects %0d,",
              " capacity %0d, readbacks %0d"}, same_slot_fill_replace, pending_fill,
               accepted_candidate, answer_early, race_rejects, capacity_rejects, readbacks);
    foreach (reason_count[r]) $display("reason %0d: %0d", r, reason_count[r]);
    if (anomaly_count[ANOMALY_OVERFILL] == 0 || anomaly_count[ANOMALY_LATE_FILL] == 0
        || anomaly_count[ANOMALY_UNATTRIBUTED] == 0 || pending_fill == 0
        || readbacks < int'(NUM_HANDLES)) begin
      fail("a required corner case did not occur");
    end
    if (inflight_targets == 0 || chained_reports == 0) fail("no record on an order in flight");
    if ($test$plusargs("expect_reuse") && reused_handles == 0) begin
      fail("handles were not reused past the handle count");
    end
    if ($test$plusargs("expect_stale") && (stale_reports == 0 || aliased_reports == 0)) begin
      fail("no stale report on a reused handle");
    end
    if ($test$plusargs("expect_capacity") && capacity_rejects == 0) begin
      fail("no order was rejected for handle capacity");
    end
    if ($test$plusargs("expect_races")) begin
      if (same_slot_fill_replace == 0) fail("no fill and replace of one order in one slot");
      if (accepted_candidate == 0) fail("no fill four to seven slots behind a replace");
      if (answer_early == 0) fail("no answer within eight slots of its request");
      if (answer_closes == 0) fail("no replace answer that closed a filled order");
      if (NUM_SESSIONS < 4 && race_rejects == 0) fail("no replace raced by a report");
    end
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED %s", name);
    $finish;
  end

  // Watchdog
  initial begin
    longint limit;
    #1;
    limit = 64'(cycles) * 2 + 64'(NUM_HANDLES) * 4 + 100000;
    wait (cycle > limit);
    $display("ERROR watchdog: no end after %0d cycles", cycle);
    $finish;
  end

endmodule
