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
    logic [1:0] d_alt_on;
    logic [NOTIONAL_W-1:0] d_release_alt;
    logic [POSITION_W-1:0] d_release_qty_alt;
    logic [QTY_W-1:0] d_fill_qty;
    logic [NOTIONAL_W-1:0] d_fill_notional;
    logic [HANDLE_W-1:0] ctx_handle;
    logic [GEN_W-1:0] ctx_generation;
    order_rec_t ctx_matched;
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
    int pair;
    bit pair_gate;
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
  szp_recancel_if recancel (.clk(clk));

  szp_order_table #(
      .NUM_HANDLES(NUM_HANDLES)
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
      .clk     (clk),
      .rst     (rst),
      .slot    (slot),
      .lookup  (lookup),
      .ledger  (ledger),
      .link    (link),
      .delta   (delta),
      .anomaly (anomaly),
      .recancel(recancel)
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
  int near_accepted;
  int near_rejected;
  int near_variants;
  longint rejected_replace_slot[int];
  int capacity_rejects;
  int closes;
  int inflight_targets;
  int stale_reports;
  int aliased_reports;
  int answer_closes;
  int chained_reports;
  longint last_report_slot[int];
  int readbacks;

  // Gate cancels
  int unsigned gate_percent;
  int gate_reasons[int];
  int related_records;

  // Directed cases: replaces raced by reports, then gate cancels
  localparam int unsigned CASE_KINDS = 6;
  localparam int unsigned REPLACE_CASES = CASE_KINDS * 3 * 2;
  localparam int unsigned GATE_CASES = 12;

  // Directed cases: a gate cancel and a replace of one order in adjacent slots, in either
  // order and each accepted or rejected, then a report and a gate cancel behind it
  localparam int unsigned PAIR_REPORTS = 4;
  localparam int unsigned PAIR_CASES = 2 * 4 * 3 * 3 * PAIR_REPORTS;
  localparam int unsigned PAIR_FIRST = REPLACE_CASES + GATE_CASES;
  localparam int unsigned CASE_COUNT = PAIR_FIRST + PAIR_CASES;
  localparam longint REPLACE_STEP = 16;
  bit directed;
  int unsigned case_index;
  longint case_start;
  int directed_accepted;
  int directed_rejected;
  int directed_reports;
  bit pair_gate_accepted[PAIR_CASES];
  bit pair_replace_accepted[PAIR_CASES];
  int pair_outcomes[4];
  int pair_reports;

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
    x.d_alt_on = '0;
    x.d_release_alt = '0;
    x.d_release_qty_alt = '0;
    x.d_fill_qty = '0;
    x.d_fill_notional = '0;
    x.ctx_handle = '0;
    x.ctx_generation = '0;
    x.ctx_matched = '0;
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
    x.pair = -1;
    x.pair_gate = 0;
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
    rejected_replace_slot.delete();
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

      // Name the other side now and then, or a side byte above 1, which reads as a buy
      case ($urandom_range(39))
        0: r.side = o.sell ? SIDE_BUY : SIDE_SELL;
        1: r.side = o.sell ? 8'($urandom_range(255, 2)) : SIDE_SELL;
        2: if (!o.sell) r.side = 8'($urandom_range(255, 2));
        default: ;
      endcase
      kind = $urandom_range(19);
      if (pick < 20 && kind > 7 && kind < 12) kind = 12 + $urandom_range(7);
      if ($urandom_range(99) < churn_percent) begin
        kind = 8;

        // Keep a churned cancel on its order's side, so that it frees the handle
        r.side = o.sell ? SIDE_SELL : SIDE_BUY;
      end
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
    logic [NOTIONAL_W-1:0] released;
    logic [POSITION_W-1:0] released_qty;
    bit alt;
    if (!x.exe_valid) begin
      if (x.d_apply || x.anomaly != '0 || x.delete_valid) fail("lane activity without a report");
      return;
    end
    e = model.exec(x.session, x.exe, x.exe_reason != REASON_NONE, x.position_full, at);
    checks++;

    // Take the release variant that the accepts of the two slots ahead select
    alt = (x.d_alt_on[0] && slots[ring(at-1)].used && slots[ring(at-1)].accepted)
        || (x.d_alt_on[1] && slots[ring(at-2)].used && slots[ring(at-2)].accepted);
    released = alt ? x.d_release_alt : x.d_release;
    released_qty = alt ? x.d_release_qty_alt : x.d_release_qty;
    if (x.d_alt_on != '0) near_variants++;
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
      if (released != e.release_notional[NOTIONAL_W-1:0]) begin
        fail($sformatf(
             "slot %0d type %h handle %0d release %0d (variants %b), want %0d",
             at,
             x.exe.msg_type,
             x.exe.handle,
             released,
             x.d_alt_on,
             e.release_notional
             ));
      end
      if (released_qty != POSITION_W'(e.release_qty)) begin
        fail($sformatf("slot %0d release qty %0d, want %0d", at, released_qty, e.release_qty));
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

  // Handle that an order record names, by its lookup or as a gate cancel
  function automatic int handle_of(slot_t x);
    if (order_model::is_gate(x.ord)) return int'(x.ord.handle);
    return x.lookup_hit ? int'(x.lookup_handle) : -1;
  endfunction

  // Live order that a record matched, as the order table presents it at L
  function automatic order_rec_t expect_matched(int target);
    order_rec_t m;
    order_t o;
    m = '0;
    if (target < 0) return m;
    o = model.orders[target];
    m.session = 8'(o.session);
    m.side = o.sell ? SIDE_SELL : SIDE_BUY;
    m.coid = o.coid;
    m.price = o.negative ? ~o.magnitude + 1'b1 : o.magnitude;
    m.quantity = QTY_W'(o.quantity);
    m.account = o.account;
    m.instrument = o.instrument;
    m.handle = HANDLE_W'(target);
    m.generation = GEN_W'(o.generation);
    return m;
  endfunction

  // Check the order lane of a slot at its L and apply an accepted order
  task automatic check_order(longint at, slot_t x, logic [1:0] combination);
    order_expect_t d;
    reason_e want;
    bit related;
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

    d = model.decide(x.session, x.ord, at);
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
    // The other combinations agree unless a record of the same order is one or two slots
    // ahead, whose accept they assume otherwise
    related = 1'b0;
    for (int k = 1; k <= 2; k++) begin
      slot_t y;
      y = slots[ring(at-longint'(k))];
      if (y.used && y.ord_valid && handle_of(y) >= 0 && handle_of(y) == handle_of(x)) begin
        related = 1'b1;
      end
    end
    for (int k = 0; k < 4; k++) begin
      if (!related && x.verdict[k] != d.reason && !(d.reason == REASON_NONE
          && x.verdict[k] == REASON_CAPACITY_ORDERS)) begin
        fail($sformatf("slot %0d verdict %0d for combination %0d", at, x.verdict[k], k));
      end
    end
    if (related) related_records++;
    reason_count[int'(want)]++;
    if (want == REASON_CAPACITY_ORDERS) capacity_rejects++;
    if (x.ord.msg_type == TYPE_REPLACE && d.target >= 0 && !x.accepted) begin
      rejected_replace_slot[d.target] = at;
    end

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

    if (order_model::is_gate(x.ord)) gate_reasons[int'(want)]++;
    if (x.ctx_matched != expect_matched(d.target)) begin
      fail($sformatf("slot %0d type %h matched %p, want %p", at, x.ord.msg_type, x.ctx_matched,
                     expect_matched(d.target)));
    end

    if (x.pair >= 0) begin
      if (x.pair_gate) pair_gate_accepted[x.pair] = x.accepted;
      else pair_replace_accepted[x.pair] = x.accepted;
    end else if (directed && x.ord.msg_type == TYPE_REPLACE) begin
      if (x.accepted) directed_accepted++;
      else directed_rejected++;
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
    if (o.replace_pending && at - o.replace_slot <= 3) near_accepted++;
    if (rejected_replace_slot.exists(handle) && at - rejected_replace_slot[handle] <= 3) begin
      near_rejected++;
    end
  endtask

  // Client order ID of a directed case
  function automatic logic [COID_W-1:0] case_coid(int unsigned index);
    return {8'hD0, 24'h0, 32'(index)};
  endfunction

  // Report for the order of a directed case, from the model
  function automatic exec_rec_t case_report(int handle, logic [TYPE_W-1:0] kind,
                                            logic [QTY_W-1:0] quantity);
    exec_rec_t r;
    order_t o;
    o = model.orders[handle];
    r = '0;
    r.msg_type = kind;
    r.session = 8'(o.session);
    r.seq_num = sequence_number++;
    r.handle = HANDLE_W'(handle);
    r.generation = GEN_W'(o.generation);
    r.coid = o.coid;
    r.account = o.account;
    r.instrument = o.instrument;
    r.side = o.sell ? SIDE_SELL : SIDE_BUY;
    r.last_qty = quantity;
    r.last_price = 64'd1000;
    return r;
  endfunction

  // Gate cancel of a live order, with its generation or the next one
  function automatic order_rec_t gate_cancel(int handle, bit stale);
    order_rec_t r;
    order_t o;
    o = model.orders[handle];
    r = '0;
    r.msg_type = TYPE_CANCEL;
    r.flags[FLAG_GATE_CANCEL] = 1'b1;
    r.session = 8'(o.session);
    r.handle = HANDLE_W'(handle);
    r.generation = GEN_W'(o.generation + (stale ? 1 : 0));
    r.account = o.account;
    return r;
  endfunction

  // Gate cancel for random traffic: a live order, often the one of the slot's report, a
  // stale generation or an order that has ended
  function automatic order_rec_t random_gate(int unsigned session, int same_target);
    order_rec_t r;
    int handle;
    int unsigned pick;
    pick = $urandom_range(99);
    handle = (same_target >= 0 && pick < 30) ? same_target : pick_live(session);
    if (handle >= 0 && pick < 85) return gate_cancel(handle, pick >= 75);
    r = '0;
    r.msg_type = TYPE_CANCEL;
    r.flags[FLAG_GATE_CANCEL] = 1'b1;
    r.session = 8'(session);
    foreach (closed_list[i]) begin
      if (closed_list[i].session == session && $urandom_range(3) == 0) begin
        r.handle = HANDLE_W'(closed_list[i].handle);
        r.generation = GEN_W'(closed_list[i].generation);
        r.account = closed_list[i].account;
      end
    end
    return r;
  endfunction

  // Client cancel of a directed case
  function automatic order_rec_t case_cancel(int unsigned index);
    order_rec_t r;
    r = '0;
    r.msg_type = TYPE_CANCEL;
    r.seq_num = sequence_number++;
    r.coid = case_coid(index);
    r.account = 16'd1;
    r.instrument = 32'd100;
    r.side = index[0] ? SIDE_SELL : SIDE_BUY;
    return r;
  endfunction

  // Gate cancel cases: matched, stale generation, cancel pending ahead, racing a fill,
  // sharing a slot with a report, and a client cancel behind a gate cancel
  task automatic gate_case(ref slot_t x, input longint step, input int unsigned kind,
                           input int handle);
    if (handle < 0) return;
    case (kind)
      0: if (step == REPLACE_STEP) x.ord = gate_cancel(handle, 1'b0);
      1: if (step == REPLACE_STEP) x.ord = gate_cancel(handle, 1'b1);
      2, 3, 4: begin
        if (step == REPLACE_STEP) x.ord = case_cancel(case_index);
        if (step == REPLACE_STEP + longint'(kind == 4 ? 8 : kind - 1)) begin
          x.ord = gate_cancel(handle, 1'b0);
        end
      end
      5: begin
        if (step == REPLACE_STEP) begin
          x.exe_valid = 1'b1;
          x.exe = case_report(handle, EXEC_FILL, 32'd100);
        end
        if (step == REPLACE_STEP + 1) x.ord = gate_cancel(handle, 1'b0);
      end
      6, 7: begin
        if (step == REPLACE_STEP) begin
          x.exe_valid = 1'b1;
          x.exe = case_report(handle, EXEC_FILL, (kind == 6) ? 32'd100 : 32'd30);
          x.ord = gate_cancel(handle, 1'b0);
        end
      end
      8, 9: begin
        if (step == REPLACE_STEP) begin
          x.ord = case_cancel(case_index);
          if (kind == 8) x.other = REASON_OPEN_BUY_LIMIT;
        end
        if (step == REPLACE_STEP + 1) begin
          x.exe_valid = 1'b1;
          x.exe = case_report(handle, EXEC_FILL, 32'd100);
        end
        if (step == REPLACE_STEP + 2) x.ord = gate_cancel(handle, 1'b0);
      end
      default: begin
        if (step == REPLACE_STEP) x.ord = gate_cancel(handle, 1'b0);
        if (step == REPLACE_STEP + longint'(kind - 9)) x.ord = case_cancel(case_index);
      end
    endcase
    x.ord_valid = x.ord.msg_type != '0;
  endtask

  // Client replace of a directed case
  function automatic order_rec_t case_replace(int unsigned index, logic [QTY_W-1:0] quantity);
    order_rec_t r;
    r = '0;
    r.msg_type = TYPE_REPLACE;
    r.seq_num = sequence_number++;
    r.coid = case_coid(index);
    r.account = 16'd1;
    r.instrument = 32'd100;
    r.side = index[0] ? SIDE_SELL : SIDE_BUY;
    r.quantity = quantity;
    r.price = 64'(1007 + index);
    return r;
  endfunction

  // Decode a pair case: report kind, distance of the report behind the second request,
  // offset of the trailing gate cancel, intended outcomes and the order of the two requests
  function automatic void pair_plan(int unsigned index, output int unsigned kind,
                                    output longint distance, output longint trail,
                                    output bit gate_accept, output bit replace_accept,
                                    output bit replace_first);
    kind = index % PAIR_REPORTS;
    distance = longint'(1 + (index / PAIR_REPORTS) % 3);
    trail = longint'((index / (PAIR_REPORTS * 3)) % 3);
    gate_accept = ((index / (PAIR_REPORTS * 9)) % 2) == 0;
    replace_accept = ((index / (PAIR_REPORTS * 18)) % 2) == 0;
    replace_first = index >= PAIR_CASES / 2;
  endfunction

  // Gate cancel and replace of one order, then a report and a gate cancel that reads its
  // closure; a rejected gate cancel names the next generation
  task automatic pair_case(ref slot_t x, input longint step, input int unsigned index,
                           input int handle);
    int unsigned kind;
    longint distance;
    longint trail;
    longint report_step;
    bit gate_accept;
    bit replace_accept;
    bit replace_first;
    if (handle < 0) return;
    pair_plan(index, kind, distance, trail, gate_accept, replace_accept, replace_first);
    report_step = REPLACE_STEP + 1 + distance;

    // Place the two requests in adjacent slots
    if (step == REPLACE_STEP + longint'(replace_first ? 1 : 0)) begin
      x.ord = gate_cancel(handle, !gate_accept);
      x.pair = int'(index);
      x.pair_gate = 1'b1;
    end
    if (step == REPLACE_STEP + longint'(replace_first ? 0 : 1)) begin
      x.ord = case_replace(case_index, ((index / PAIR_REPORTS) % 2 == 1) ? 32'd60 : 32'd150);
      x.other = replace_accept ? REASON_NONE : REASON_OPEN_BUY_LIMIT;
      x.pair = int'(index);
    end

    // Report behind both, with the trailing gate cancel in its slot or one or two after
    if (step == report_step) begin
      x.exe_valid = 1'b1;
      case (kind)
        0: x.exe = case_report(handle, EXEC_FILL, 32'd100);
        1: x.exe = case_report(handle, EXEC_PARTIAL_FILL, 32'd30);
        2: x.exe = case_report(handle, EXEC_CANCELLED, 32'd0);
        default: x.exe = case_report(handle, EXEC_REJECTED, 32'd0);
      endcase
      pair_reports++;
    end
    if (step == report_step + trail) x.ord = gate_cancel(handle, 1'b0);

    // Close what is left so that the handle returns
    if (step == report_step + 8) begin
      x.exe_valid = 1'b1;
      x.exe = case_report(handle, EXEC_CANCELLED, 32'd0);
    end
    x.ord_valid = x.ord.msg_type != '0;
  endtask

  // Check that a pair case met the outcomes it was planned for. An accepted gate cancel
  // ahead of the replace rejects it with CANCEL_PENDING
  function automatic void pair_done(int unsigned index);
    int unsigned kind;
    longint distance;
    longint trail;
    bit gate_accept;
    bit replace_accept;
    bit replace_first;
    bit replace_want;
    pair_plan(index, kind, distance, trail, gate_accept, replace_accept, replace_first);
    replace_want = replace_accept && (replace_first || !gate_accept);
    if (pair_gate_accepted[index] != gate_accept || pair_replace_accepted[index] != replace_want)
    begin
      fail($sformatf("pair case %0d: gate cancel accepted %0d and replace %0d, want %0d and %0d",
                     index, pair_gate_accepted[index], pair_replace_accepted[index],
                     gate_accept, replace_want));
    end
    pair_outcomes[{pair_gate_accepted[index], pair_replace_accepted[index]}]++;
  endfunction

  // A new order, a replace accepted or rejected, then one report one to three slots later
  task automatic directed_slot(ref slot_t x, input longint at);
    longint step;
    int unsigned kind;
    longint distance;
    bit accept;
    int handle;
    if (x.session != 0 || case_index >= CASE_COUNT) return;
    step = (at - case_start) / longint'(NUM_SESSIONS);
    kind = case_index % CASE_KINDS;
    distance = longint'(1 + (case_index / CASE_KINDS) % 3);
    accept = case_index < REPLACE_CASES / 2;
    handle = model.find(0, case_coid(case_index));

    if (case_index >= PAIR_FIRST && step > 0) begin
      if (step < REPLACE_STEP + 24) begin
        pair_case(x, step, case_index - PAIR_FIRST, handle);
      end else begin
        pair_done(case_index - PAIR_FIRST);
        case_index++;
        case_start = at + longint'(NUM_SESSIONS);
      end
    end else if (case_index >= REPLACE_CASES && step > 0) begin
      if (step < REPLACE_STEP + 14) begin
        gate_case(x, step, case_index - REPLACE_CASES, handle);
      end else if (step == REPLACE_STEP + 14 && handle >= 0) begin
        x.exe_valid = 1'b1;
        x.exe = case_report(handle, EXEC_CANCELLED, 32'd0);
      end else if (step >= REPLACE_STEP + 24) begin
        case_index++;
        case_start = at + longint'(NUM_SESSIONS);
      end
    end else if (step == 0) begin
      x.ord_valid = 1'b1;
      x.ord = '0;
      x.ord.msg_type = TYPE_NEW;
      x.ord.seq_num = sequence_number++;
      x.ord.coid = case_coid(case_index);
      x.ord.account = 16'd1;
      x.ord.instrument = 32'd100;
      x.ord.side = case_index[0] ? SIDE_SELL : SIDE_BUY;
      x.ord.quantity = 32'd100;
      x.ord.price = 64'(1000 + case_index);
    end else if (step == REPLACE_STEP) begin
      if (handle < 0) fail($sformatf("directed case %0d: order not live", case_index));
      x.ord_valid = 1'b1;
      x.ord = case_replace(case_index, case_index[1] ? 32'd60 : 32'd150);
      x.other = accept ? REASON_NONE : REASON_OPEN_BUY_LIMIT;
    end else if (step == REPLACE_STEP + distance && handle >= 0) begin
      x.exe_valid = 1'b1;
      case (kind)
        0: x.exe = case_report(handle, EXEC_FILL, 32'd100);
        1: x.exe = case_report(handle, EXEC_PARTIAL_FILL, 32'd30);
        2: x.exe = case_report(handle, EXEC_REPLACED, 32'd0);
        3: x.exe = case_report(handle, EXEC_REPLACE_REJECTED, 32'd0);
        4: x.exe = case_report(handle, EXEC_CANCELLED, 32'd0);
        default: x.exe = case_report(handle, EXEC_REJECTED, 32'd0);
      endcase
      directed_reports++;
    end else if (step == REPLACE_STEP + distance + 8 && handle >= 0) begin
      // Close what is left so that the handle returns
      x.exe_valid = 1'b1;
      x.exe = case_report(handle, EXEC_CANCELLED, 32'd0);
    end else if (step >= REPLACE_STEP + distance + 20) begin
      case_index++;
      case_start = at + longint'(NUM_SESSIONS);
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
    if (s10.used && s10.ord_valid && order_model::is_gate(s10.ord)) begin
      final_reason = s10.verdict[combination];
      accept = final_reason == REASON_NONE;
    end else if (s10.used && s10.ord_valid) begin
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

    // Lookup result of stage 3, its handle a cycle ahead and capacity input of stage 9
    s3 = slots[ring(at-3)];
    lookup.ord_instr_hit = 1'b0;
    lookup.ord_instr_index = '0;
    lookup.ord_instr_index_ahead = '0;
    lookup.ord_coid_hit = s3.used && s3.lookup_hit;
    lookup.ord_coid_handle = HANDLE_W'(s3.lookup_handle);
    lookup.ord_coid_generation = GEN_W'(s3.lookup_generation);
    lookup.ord_coid_handle_ahead = HANDLE_W'(slots[ring(at-2)].lookup_handle);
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
    if (traffic && directed) begin
      directed_slot(x, at);
    end else if (traffic) begin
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
      end else if ($urandom_range(99) < gate_percent) begin
        x.ord_valid = 1'b1;
        x.ord = random_gate(s, x.exe_valid ? target : -1);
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
    if (x.ord_valid && !order_model::is_gate(x.ord)) begin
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
    slots[ring(at-8)].d_alt_on = delta.release_alt_on;
    slots[ring(at-8)].d_release_alt = delta.release_notional_alt;
    slots[ring(at-8)].d_release_qty_alt = delta.release_qty_alt;
    slots[ring(at-8)].d_fill_qty = delta.fill_qty;
    slots[ring(at-8)].d_fill_notional = delta.fill_notional;
    slots[ring(at-10)].ctx_handle = ctx.handle;
    slots[ring(at-10)].ctx_generation = ctx.generation;
    slots[ring(at-10)].ctx_matched = ctx.matched;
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
    slot_t s3;

    // Give the records in flight their lookup results up to the reset edge
    if (traffic) begin
      s3 = slots[ring(cycle-3)];
      lookup.ord_coid_hit = s3.used && s3.lookup_hit;
      lookup.ord_coid_handle = HANDLE_W'(s3.lookup_handle);
      lookup.ord_coid_generation = GEN_W'(s3.lookup_generation);
      lookup.ord_coid_handle_ahead = HANDLE_W'(slots[ring(cycle-2)].lookup_handle);
    end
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
    directed = $test$plusargs("directed");
    if (!$value$plusargs("gate=%d", gate_percent)) gate_percent = 0;
    directed_accepted = 0;
    directed_rejected = 0;
    directed_reports = 0;
    pair_reports = 0;
    foreach (pair_outcomes[k]) pair_outcomes[k] = 0;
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
      case_index = 0;
      case_start = cycle;
      while (case_start % longint'(NUM_SESSIONS) != 0) case_start++;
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
    $display("anomalies: unknown %0d late %0d overfill %0d unattributed %0d unexpected %0d",
             anomaly_count[ANOMALY_UNKNOWN], anomaly_count[ANOMALY_LATE_FILL],
             anomaly_count[ANOMALY_OVERFILL], anomaly_count[ANOMALY_UNATTRIBUTED],
             anomaly_count[ANOMALY_UNEXPECTED]);
    $display("anomalies: position full %0d malformed %0d", anomaly_count[ANOMALY_POSITION_FULL],
             anomaly_count[ANOMALY_MALFORMED]);
    $display(
        "reports: %0d stale after reuse, %0d with an aliasing generation, %0d answers that close",
        stale_reports, aliased_reports, answer_closes);
    $display("in flight: %0d records on orders created in flight, %0d reports chained on one order",
             inflight_targets, chained_reports);
    $display("races: same-slot fill and replace %0d, fill with replace pending %0d",
             same_slot_fill_replace, pending_fill);
    $display("races: four to seven slots behind %0d, early answers %0d", accepted_candidate,
             answer_early);
    $display("races: one to three slots behind %0d accepted and %0d rejected replaces",
             near_accepted, near_rejected);
    $display("races: %0d reports with release variants, capacity %0d, readbacks %0d",
             near_variants, capacity_rejects, readbacks);
    $display("reports on the other side of their order: %0d", model.side_mismatches);
    foreach (reason_count[r]) $display("reason %0d: %0d", r, reason_count[r]);
    foreach (gate_reasons[r]) $display("gate cancel reason %0d: %0d", r, gate_reasons[r]);
    $display("records one or two slots behind a record of their order: %0d", related_records);
    if ((directed || gate_percent > 0) && (!gate_reasons.exists(int'(REASON_NONE))
        || !gate_reasons.exists(int'(REASON_UNKNOWN_ORDER))
        || !gate_reasons.exists(int'(REASON_CANCEL_PENDING)))) begin
      fail("gate cancels did not meet every outcome");
    end
    if (directed) begin
      $display("directed: %0d cases, %0d replaces accepted, %0d rejected, %0d reports",
               case_index, directed_accepted, directed_rejected, directed_reports);
      // Both traffic phases run every case
      $display("directed pairs: %0d reports, outcomes %0d %0d %0d %0d (gate and replace rejected,",
               pair_reports, pair_outcomes[0], pair_outcomes[1], pair_outcomes[2],
               pair_outcomes[3]);
      $display("  replace accepted, gate accepted, both accepted)");
      if (case_index != CASE_COUNT || directed_accepted != int'(REPLACE_CASES)
          || directed_rejected != int'(REPLACE_CASES)
          || directed_reports != 2 * int'(REPLACE_CASES)
          || pair_reports != 2 * int'(PAIR_CASES) || pair_outcomes[0] == 0
          || pair_outcomes[1] == 0 || pair_outcomes[2] == 0 || pair_outcomes[3] == 0) begin
        fail("directed cases did not all run as planned");
      end
    end else if (anomaly_count[ANOMALY_OVERFILL] == 0 || anomaly_count[ANOMALY_LATE_FILL] == 0
        || anomaly_count[ANOMALY_UNATTRIBUTED] == 0 || model.side_mismatches == 0
        || pending_fill == 0
        || readbacks < int'(NUM_HANDLES)) begin
      fail("a required corner case did not occur");
    end
    if (!directed && (inflight_targets == 0 || chained_reports == 0)) begin
      fail("no record on an order in flight");
    end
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
      if (NUM_SESSIONS < 4 && (near_accepted == 0 || near_rejected == 0 || near_variants == 0))
      begin
        fail("no report one to three slots behind an accepted and a rejected replace");
      end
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
