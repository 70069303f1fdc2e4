// Order lifecycle reference model

package order_model_pkg;
  import szp_pkg::*;

  typedef logic [127:0] wide_t;

  localparam longint unsigned QTY_MAX = 64'hFFFF_FFFF;
  localparam int unsigned ANSWER_GAP = 8;
  localparam int unsigned FREE_DELAY = 3;

  typedef struct {
    bit allocated;
    bit live;
    int unsigned generation;
    int unsigned session;
    logic [15:0] account;
    logic [31:0] instrument;
    bit sell;
    logic [63:0] coid;
    longint unsigned quantity;
    logic [63:0] magnitude;
    bit negative;
    longint unsigned new_quantity;
    logic [63:0] new_magnitude;
    bit new_negative;
    bit replace_pending;
    bit cancel_pending;
    longint replace_slot;
    longint cancel_slot;
    longint unsigned filled;
    longint created;
  } order_t;

  typedef struct {
    int unsigned handle;
    int unsigned generation;
    longint ready;
  } free_t;

  // Expected outcome of an execution report
  typedef struct {
    bit apply;
    bit sell;
    wide_t release_notional;
    longint unsigned release_qty;
    bit fill;
    longint unsigned fill_qty;
    wide_t fill_notional;
    logic [7:0] anomaly;
    bit closed;
    int unsigned handle;
    int unsigned generation;
    int unsigned session;
    logic [63:0] coid;
  } exec_expect_t;

  // Expected outcome of an order record
  typedef struct {
    reason_e reason;
    bit capacity;
    wide_t reserve_delta;
    longint unsigned qty_delta;
    bit risk_check;
    bit sell;
    int target;
  } order_expect_t;

  function automatic exec_expect_t no_exec();
    exec_expect_t e;
    e.apply = 0;
    e.sell = 0;
    e.release_notional = '0;
    e.release_qty = 0;
    e.fill = 0;
    e.fill_qty = 0;
    e.fill_notional = '0;
    e.anomaly = '0;
    e.closed = 0;
    e.handle = 0;
    e.generation = 0;
    e.session = 0;
    e.coid = '0;
    return e;
  endfunction

  function automatic logic [63:0] magnitude_of(input logic [63:0] price);
    return price[63] ? (~price + 64'd1) : price;
  endfunction

  function automatic longint unsigned leaves(input longint unsigned quantity,
                                             input longint unsigned filled);
    return (quantity > filled) ? quantity - filled : 0;
  endfunction

  function automatic wide_t notional(input logic [63:0] size, input longint unsigned qty);
    return wide_t'(size) * wide_t'(qty);
  endfunction

  // The package holds the model class of the same purpose
  /* verilator lint_off DECLFILENAME */
  class order_model;
    /* verilator lint_on DECLFILENAME */
    int unsigned num_handles;
    order_t orders[];
    int unsigned fresh_next;
    free_t free_queue[$];
    int live_by_key[string];
    int unsigned side_mismatches;

    function new(int unsigned handles);
      num_handles = handles;
      orders = new[handles];
      side_mismatches = 0;
      reset();
    endfunction

    function void reset();
      foreach (orders[h]) orders[h] = '{default: 0};
      fresh_next = 0;
      free_queue.delete();
      live_by_key.delete();
    endfunction

    static function string key(int unsigned session, logic [63:0] coid);
      return $sformatf("%0d:%h", session, coid);
    endfunction

    // Reservation rule of the specification
    function wide_t reserved(order_t o);
      wide_t current;
      wide_t pending;
      if (!o.live) return '0;
      current = notional(o.magnitude, leaves(o.quantity, o.filled));
      pending = o.replace_pending ? notional(o.new_magnitude, leaves(o.new_quantity, o.filled)) :
          '0;
      return (current > pending) ? current : pending;
    endfunction

    function longint unsigned reserved_qty(order_t o);
      longint unsigned current;
      longint unsigned pending;
      if (!o.live) return 0;
      current = leaves(o.quantity, o.filled);
      pending = o.replace_pending ? leaves(o.new_quantity, o.filled) : 0;
      return (current > pending) ? current : pending;
    endfunction

    // Handles ready for an allocation at L
    function int unsigned available(longint at);
      int unsigned count;
      count = num_handles - fresh_next;
      foreach (free_queue[i]) if (free_queue[i].ready <= at) count++;
      return count;
    endfunction

    function int find(int unsigned session, logic [63:0] coid);
      string k;
      k = key(session, coid);
      if (live_by_key.exists(k)) return live_by_key[k];
      return -1;
    endfunction

    // Queue the handle of an order that closed at L
    function void release_handle(int unsigned handle, longint at);
      order_t o;
      o = orders[handle];
      live_by_key.delete(key(o.session, o.coid));
      free_queue.push_back('{handle: handle, generation: (o.generation + 1) % 256,
                           ready: at + longint'(FREE_DELAY)});
    endfunction

    // Execution report at its L; sequence number and reserved bytes do not matter here
    /* verilator lint_off UNUSEDSIGNAL */
    function exec_expect_t exec(int unsigned session, exec_rec_t report, bit malformed,
                                bit position_full, longint slot);
      exec_expect_t e;
      order_t o;
      bit is_fill;
      bit matched;
      wide_t prior;
      longint unsigned prior_qty;
      longint unsigned quantity;
      int unsigned handle;

      e = no_exec();
      handle = 32'(report.handle);
      if (malformed) begin
        e.anomaly[ANOMALY_MALFORMED] = 1;
        return e;
      end
      e.apply = 1;
      is_fill = report.msg_type == EXEC_FILL || report.msg_type == EXEC_PARTIAL_FILL;
      quantity = longint'(report.last_qty);
      e.fill = is_fill;
      e.fill_qty = quantity;
      e.fill_notional = notional(magnitude_of(report.last_price), quantity);
      e.sell = report.side == SIDE_SELL;
      if (is_fill && position_full) e.anomaly[ANOMALY_POSITION_FULL] = 1;

      matched = 0;
      if (handle < num_handles) begin
        o = orders[handle];
        matched = o.allocated && o.generation == 32'(report.generation) && o.session == session
            && o.coid == report.coid && o.account == report.account
            && o.instrument == report.instrument && o.created < slot;
        if (matched && o.sell != e.sell) side_mismatches++;
        matched = matched && o.sell == e.sell;
      end
      if (!matched) begin
        e.anomaly[is_fill?ANOMALY_UNATTRIBUTED : ANOMALY_UNKNOWN] = 1;
        return e;
      end
      e.sell = o.sell;
      if (!o.live) begin
        e.anomaly[is_fill?ANOMALY_LATE_FILL : ANOMALY_UNEXPECTED] = 1;
        return e;
      end

      prior = reserved(o);
      prior_qty = reserved_qty(o);
      case (report.msg_type)
        EXEC_FILL, EXEC_PARTIAL_FILL: begin
          if (quantity > leaves(o.quantity, o.filled)) e.anomaly[ANOMALY_OVERFILL] = 1;
          o.filled = o.filled + quantity;
        end
        EXEC_CANCELLED, EXEC_REJECTED: begin
          o.live = 0;
        end
        EXEC_REPLACED, EXEC_REPLACE_REJECTED: begin
          if (o.replace_pending && slot - o.replace_slot >= longint'(ANSWER_GAP)) begin
            if (report.msg_type == EXEC_REPLACED) begin
              o.quantity  = o.new_quantity;
              o.magnitude = o.new_magnitude;
              o.negative  = o.new_negative;
            end
            o.replace_pending = 0;
          end else begin
            e.anomaly[ANOMALY_UNEXPECTED] = 1;
          end
        end
        EXEC_CANCEL_REJECTED: begin
          if (o.cancel_pending && slot - o.cancel_slot >= longint'(ANSWER_GAP))
            o.cancel_pending = 0;
          else e.anomaly[ANOMALY_UNEXPECTED] = 1;
        end
        default: ;
      endcase
      if (o.live && leaves(
              o.quantity, o.filled
          ) == 0 && !o.replace_pending && !o.cancel_pending) begin
        o.live = 0;
      end
      orders[handle] = o;
      e.release_notional = prior - reserved(o);
      e.release_qty = prior_qty - reserved_qty(o);
      if (!o.live) begin
        release_handle(handle, slot + 10);
        e.closed = 1;
        e.handle = handle;
        e.generation = o.generation;
        e.session = o.session;
        e.coid = o.coid;
      end
      return e;
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    // Order record at its L
    /* verilator lint_off UNUSEDSIGNAL */
    function order_expect_t decide(int unsigned session, order_rec_t record, longint slot);
      order_expect_t d;
      order_t o;
      order_t after;
      bit side_ok;
      bit mismatch;
      wide_t prior;
      longint unsigned prior_qty;

      d.reason = REASON_NONE;
      d.capacity = 0;
      d.reserve_delta = '0;
      d.qty_delta = 0;
      d.risk_check = 0;
      d.target = find(session, record.coid);
      if (is_gate(record)) d.target = gate_target(record);
      d.sell = record.side == SIDE_SELL;
      side_ok = record.side == SIDE_BUY || record.side == SIDE_SELL;
      if (d.target >= 0) o = orders[d.target];
      mismatch = d.target >= 0 && (o.account != record.account || o.instrument != record.instrument
          || o.sell != (record.side == SIDE_SELL) || !side_ok);

      case (record.msg_type)
        TYPE_NEW: begin
          d.risk_check = 1;
          d.reserve_delta = notional(magnitude_of(record.price), longint'(record.quantity));
          d.qty_delta = longint'(record.quantity);
          if (d.target >= 0) d.reason = REASON_DUPLICATE_COID;
          else if (available(slot + 10) == 0) d.capacity = 1;
        end
        TYPE_CANCEL: begin
          if (d.target < 0) d.reason = REASON_UNKNOWN_ORDER;
          else if (mismatch && !is_gate(record)) d.reason = REASON_ORDER_MISMATCH;
          else if (o.cancel_pending) d.reason = REASON_CANCEL_PENDING;
        end
        TYPE_REPLACE: begin
          if (d.target < 0) d.reason = REASON_UNKNOWN_ORDER;
          else if (mismatch) d.reason = REASON_ORDER_MISMATCH;
          else if (o.cancel_pending) d.reason = REASON_CANCEL_PENDING;
          else if (o.replace_pending) d.reason = REASON_REPLACE_PENDING;
          else if (longint'(record.quantity) <= o.filled) d.reason = REASON_QTY_BELOW_FILLED;
          else begin
            prior = reserved(o);
            prior_qty = reserved_qty(o);
            after = o;
            after.replace_pending = 1;
            after.new_quantity = longint'(record.quantity);
            after.new_magnitude = magnitude_of(record.price);
            if (reserved(after) > prior) d.reserve_delta = reserved(after) - prior;
            if (reserved_qty(after) > prior_qty) d.qty_delta = reserved_qty(after) - prior_qty;
            d.risk_check = d.reserve_delta != 0 || d.qty_delta != 0;
          end
        end
        default: ;
      endcase
      return d;
    endfunction

    // A gate cancel names its order by handle and generation
    static function bit is_gate(order_rec_t record);
      return record.msg_type == TYPE_CANCEL && record.flags[FLAG_GATE_CANCEL];
    endfunction

    function int gate_target(order_rec_t record);
      int unsigned handle;
      handle = 32'(record.handle);
      if (handle >= num_handles) return -1;
      if (!orders[handle].live || orders[handle].generation != 32'(record.generation)) return -1;
      return int'(handle);
    endfunction

    // Apply an accepted order; returns the handle of a new order
    function void accept(int unsigned session, order_rec_t record, longint slot,
                         output int unsigned handle, output int unsigned generation);
      int target;
      handle = 0;
      generation = 0;
      target = find(session, record.coid);
      if (is_gate(record)) target = gate_target(record);
      case (record.msg_type)
        TYPE_NEW: begin
          order_t o;
          if (fresh_next < num_handles) begin
            handle = fresh_next;
            generation = 0;
            fresh_next++;
          end else begin
            free_t entry;
            entry = free_queue.pop_front();
            handle = entry.handle;
            generation = entry.generation;
          end
          o = '{default: 0};
          o.allocated = 1;
          o.live = 1;
          o.generation = generation;
          o.session = session;
          o.account = record.account;
          o.instrument = record.instrument;
          o.sell = record.side == SIDE_SELL;
          o.coid = record.coid;
          o.quantity = longint'(record.quantity);
          o.magnitude = magnitude_of(record.price);
          o.negative = record.price[63];
          o.created = slot + 10;
          orders[handle] = o;
          live_by_key[key(session, record.coid)] = handle;
        end
        TYPE_CANCEL: begin
          orders[target].cancel_pending = 1;
          orders[target].cancel_slot = slot;
          handle = target;
          generation = orders[target].generation;
        end
        TYPE_REPLACE: begin
          orders[target].replace_pending = 1;
          orders[target].replace_slot = slot;
          orders[target].new_quantity = longint'(record.quantity);
          orders[target].new_magnitude = magnitude_of(record.price);
          orders[target].new_negative = record.price[63];
          handle = target;
          generation = orders[target].generation;
        end
        default: ;
      endcase
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

  endclass

endpackage
