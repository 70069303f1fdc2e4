// Order and execution lane records

package szp_order_lane_pkg;
  import szp_pkg::*;
  import szp_order_pkg::*;

  localparam int unsigned KEY_LAST = 10;
  localparam int unsigned AHEAD_LAST = 6;

  // What the report at L does, formed a cycle early on the copy that L holds
  typedef struct packed {
    logic live;
    logic answers_replace;
    logic answers_cancel;
    logic term_after;
    logic writes;
  } apply_t;

  // What a report does to its order on one view of it
  typedef struct packed {
    logic live;
    logic answers_replace;
    logic answers_cancel;
    logic changed;
    logic [ANOMALY_W-1:0] anomaly;
  } outcome_t;

  typedef struct packed {
    // Report
    logic valid;
    logic malformed;
    logic [SESSION_W-1:0] session;
    logic [HANDLE_W-1:0] handle;
    logic handle_ok;
    logic [GEN_W-1:0] generation;
    logic [COID_W-1:0] coid;
    logic [ACCOUNT_FIELD_W-1:0] account;
    logic [INSTRUMENT_ID_W-1:0] instrument;
    logic report_sell;
    logic is_fill;
    logic is_close;
    logic is_replaced;
    logic is_replace_rejected;
    logic is_cancel_rejected;
    logic [QTY_W-1:0] quantity;
    logic [PRICE_W-1:0] price_magnitude;
    logic [EXEC_LAST:1] ahead;

    // Copy of the handle, kept current by snooping
    logic captured_order;
    logic captured_exec;
    order_half_t capture_order;
    exec_half_t capture_exec;
    logic reallocated;
    order_copy_t copy;

    // View at stage 3
    logic matched;
    logic live;
    logic sell;
    logic replace_pending;
    logic cancel_pending;
    logic answers_replace;
    logic answers_cancel;
    logic changed;
    logic [QTY_W-1:0] filled;
    logic [QTY_W-1:0] before_quantity;
    terms_t current_terms;
    terms_t pending_terms;
    logic candidate;
    logic [2:0] candidate_distance;
    logic near_variant;
    logic near_replace;
    logic [1:0] near_distance;
    terms_t near_terms;
    logic [NEAR_WINDOW:1] near_open;
    logic split;
    logic candidate_behind;
    outcome_t outcome_alt;
    exec_half_t row;
    logic [ANOMALY_W-1:0] anomaly;

    // Quantities at stage 4
    logic [QTY_W-1:0] leaves_current;
    logic [QTY_W-1:0] leaves_pending;
    logic [QTY_W-1:0] leaves_near;
    after_e choice;
    after_e choice_accepted;

    // Products and reservations
    logic [7:0][31:0] products_current;
    logic [7:0][31:0] products_pending;
    logic [7:0][31:0] products_near;
    logic [NOTIONAL_W-1:0] reserved_before;
    logic [QTY_W-1:0] reserved_qty_before;
    logic [NOTIONAL_W-1:0] reserved_before_accepted;
    logic [QTY_W-1:0] reserved_qty_before_accepted;
    logic [NOTIONAL_W-1:0] product_current;
    logic [NOTIONAL_W-1:0] product_pending;
    logic [NOTIONAL_W-1:0] product_near;
    logic [NOTIONAL_W-1:0] release_current;
    logic [NOTIONAL_W-1:0] release_pending;
    logic [NOTIONAL_W-1:0] release_current_accepted;
    logic [NOTIONAL_W-1:0] release_pending_accepted;
    logic [NOTIONAL_W-1:0] released;
    logic [QTY_W-1:0] release_qty;
    logic [NOTIONAL_W-1:0] reserved_prior;
    logic [QTY_W-1:0] reserved_qty_prior;
    logic [NOTIONAL_W-1:0] fill_notional;
    logic position_full;

    // Outcome if the near request is accepted
    logic [NOTIONAL_W-1:0] alt_released;
    logic [QTY_W-1:0] alt_release_qty;
    logic [NOTIONAL_W-1:0] alt_reserved;
    logic [QTY_W-1:0] alt_reserved_qty;
    logic alt_closed;
    logic [NOTIONAL_W-1:0] alt_prior;
    logic [QTY_W-1:0] alt_prior_qty;

    // Quantities for L, by term
    logic [1:0] exceeds_leaves;
    logic [1:0] done_unfilled;
    logic [1:0] done_filled;
    logic [QTY_W-1:0] filled_after;
    apply_t apply;
  } exe_rec_t;

  // Order lane record
  typedef struct packed {
    // Record
    logic valid;
    logic readback;
    logic is_new;
    logic is_cancel;
    logic is_replace;
    logic gate;
    logic [SESSION_W-1:0] session;
    logic [COID_W-1:0] coid;
    logic [ACCOUNT_FIELD_W-1:0] account;
    logic [INSTRUMENT_ID_W-1:0] instrument;
    logic sell;
    logic side_ok;
    logic [QTY_W-1:0] quantity;
    logic [PRICE_W-1:0] magnitude;
    logic negative;
    logic [KEY_LAST:1] key_new;
    logic [NOTIONAL_W-1:0] product;

    // Target order and its copy
    logic switched;
    logic target;
    logic [HANDLE_W-1:0] handle;
    logic [GEN_W-1:0] lookup_generation;
    logic captured_order;
    logic captured_exec;
    order_half_t capture_order;
    exec_half_t capture_exec;
    order_copy_t copy;
    logic [AHEAD_LAST:0] ahead;

    // Reservation change
    logic [QTY_W-1:0] filled;
    logic [7:0][31:0] products;
    logic [NOTIONAL_W:0] unfilled_notional;
    logic [3:0] reserve_from;
    after_e same_choice;
    logic risk_check;
    logic [NOTIONAL_W-1:0] reserve_delta;
    logic [QTY_W-1:0] qty_delta;
    logic [NOTIONAL_W-1:0] reserved_after;
    logic [QTY_W-1:0] reserved_qty_after;

    // Decision
    logic [3:0] matched;
    logic depends;
    logic [3:0][REASON_W-1:0] reasons;
    logic accepted;

    // Ready for L
    logic exec_same;
    logic [1:0][PRICE_W-1:0] signed_price;
  } ord_rec_t;

  // Track writes to the copied handle; a reallocation ends the match
  function automatic exe_rec_t track(input exe_rec_t rec, input order_write_t ow,
                                     input exec_write_t xw);
    exe_rec_t result;
    result = rec;
    if (ow.valid && ow.handle == rec.handle) begin
      if (ow.allocate) result.reallocated = 1'b1;
      else result.copy.order = ow.row;
    end
    if (xw.valid && xw.handle == rec.handle) result.copy.exec = xw.row;
    return result;
  endfunction

  // Take the near requests' outcomes once their accepts are known
  function automatic exe_rec_t settle(input exe_rec_t rec, input int stage,
                                      input logic [ORDER_LAST:1] accepted);
    exe_rec_t result;
    int unsigned at;
    result = rec;

    // Any accepted request keeps the order open
    for (int d = 1; d <= int'(NEAR_WINDOW); d++) begin
      if (rec.near_open[d] && 32'(stage + d) > STAGE_LEDGER) begin
        if (accepted[stage+d]) result.row.closed = rec.alt_closed;
        result.near_open[d] = 1'b0;
      end
    end

    // Only the replace moves the reservation
    at = 32'(stage) + 32'(rec.near_distance);
    if (rec.near_variant && at > STAGE_LEDGER) begin
      if (accepted[at]) begin
        result.released = rec.alt_released;
        result.release_qty = rec.alt_release_qty;
        result.row.reserved = rec.alt_reserved;
        result.row.reserved_qty = rec.alt_reserved_qty;
        result.reserved_prior = rec.alt_prior;
        result.reserved_qty_prior = rec.alt_prior_qty;
      end
      result.near_variant = 1'b0;
    end
    return result;
  endfunction

  // Liveness, answers, term and write of the report on the copy that L holds
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic apply_t apply_of(input exe_rec_t rec);
    apply_t result;
    order_state_t state;
    state = derive(rec.copy.order, rec.copy.exec);
    result.live = rec.valid && rec.matched && !rec.reallocated && state.live;
    result.answers_replace = result.live && (rec.is_replaced || rec.is_replace_rejected)
        && rec.replace_pending;
    result.answers_cancel = result.live && rec.is_cancel_rejected && rec.cancel_pending;
    result.term_after = state.term_select ^ (result.answers_replace && rec.is_replaced);
    result.writes = result.live && (rec.is_fill || rec.is_close || result.answers_replace
        || result.answers_cancel);
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Liveness, answers and flags of a report at stage 3, from a few state fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic outcome_t outcome_of(input exe_rec_t rec, input logic matched,
                                          input order_state_t state);
    outcome_t result;
    result.live = matched && state.live;
    result.answers_replace = result.live && (rec.is_replaced || rec.is_replace_rejected)
        && state.replace_pending;
    result.answers_cancel = result.live && rec.is_cancel_rejected && state.cancel_pending;
    result.changed = rec.valid && result.live && (rec.is_fill || rec.is_close
        || result.answers_replace || result.answers_cancel);
    result.anomaly = '0;
    if (rec.valid) begin
      if (!matched) begin
        if (rec.is_fill) result.anomaly[ANOMALY_UNATTRIBUTED] = 1'b1;
        else result.anomaly[ANOMALY_UNKNOWN] = 1'b1;
      end else if (!result.live) begin
        if (rec.is_fill) result.anomaly[ANOMALY_LATE_FILL] = 1'b1;
        else result.anomaly[ANOMALY_UNEXPECTED] = 1'b1;
      end else if ((rec.is_replaced || rec.is_replace_rejected) && !state.replace_pending) begin
        result.anomaly[ANOMALY_UNEXPECTED] = 1'b1;
      end else if (rec.is_cancel_rejected && !state.cancel_pending) begin
        result.anomaly[ANOMALY_UNEXPECTED] = 1'b1;
      end
    end
    if (rec.malformed) result.anomaly[ANOMALY_MALFORMED] = 1'b1;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Two's complement of a price magnitude when its sign is set
  function automatic logic [PRICE_W-1:0] signed_of(input logic negative,
                                                   input logic [PRICE_W-1:0] value);
    return negative ? ~value + 1'b1 : value;
  endfunction

  // 3:2 compressor in 97 bits
  function automatic logic [1:0][NOTIONAL_W:0] compress_signed(input logic [NOTIONAL_W:0] a,
                                                               input logic [NOTIONAL_W:0] b,
                                                               input logic [NOTIONAL_W:0] c);
    return {((a & b) | (a & c) | (b & c)) << 1, a ^ b ^ c};
  endfunction

  // New notional less the sum of the partial products of the fill, in 97 bits so that the
  // sign is kept. One carry-save tree forms ~(~a + s), which equals a - s.
  function automatic logic [NOTIONAL_W:0] unfilled_of(input logic [NOTIONAL_W-1:0] product,
                                                      input logic [7:0][31:0] products);
    logic [ADDENDS-1:0][NOTIONAL_W-1:0] narrow;
    logic [ADDENDS-1:0][NOTIONAL_W:0] terms;
    logic [1:0][NOTIONAL_W:0] first_a;
    logic [1:0][NOTIONAL_W:0] first_b;
    logic [1:0][NOTIONAL_W:0] first_c;
    logic [1:0][NOTIONAL_W:0] second_a;
    logic [1:0][NOTIONAL_W:0] second_b;
    logic [1:0][NOTIONAL_W:0] third;
    logic [1:0][NOTIONAL_W:0] fourth;
    logic [NOTIONAL_W:0] low;
    logic [NOTIONAL_W:0] total;

    narrow = product_terms(products);
    for (int k = 0; k < int'(ADDENDS) - 1; k++) terms[k] = {1'b0, narrow[k]};
    terms[ADDENDS-1] = ~{1'b0, product};

    // Reduce nine terms to two, then add the low 96 bits in slices and fold in the top bit
    first_a = compress_signed(terms[0], terms[1], terms[2]);
    first_b = compress_signed(terms[3], terms[4], terms[5]);
    first_c = compress_signed(terms[6], terms[7], terms[8]);
    second_a = compress_signed(first_a[0], first_a[1], first_b[0]);
    second_b = compress_signed(first_b[1], first_c[0], first_c[1]);
    third = compress_signed(second_a[0], second_a[1], second_b[0]);
    fourth = compress_signed(third[0], third[1], second_b[1]);
    low = add_wide(fourth[0][NOTIONAL_W-1:0], fourth[1][NOTIONAL_W-1:0], 1'b0);
    total = {fourth[0][NOTIONAL_W] ^ fourth[1][NOTIONAL_W] ^ low[NOTIONAL_W],
             low[NOTIONAL_W-1:0]};
    return ~total;
  endfunction

  // A signed a greater than an unsigned b, from a compare tree that needs no difference
  function automatic logic greater_of(input logic [NOTIONAL_W:0] a,
                                      input logic [NOTIONAL_W-1:0] b);
    logic [127:0] greater;
    logic [127:0] equal;
    greater = '0;
    equal = '1;
    for (int i = 0; i < int'(NOTIONAL_W); i++) begin
      greater[i] = a[i] & !b[i];
      equal[i] = a[i] == b[i];
    end

    // Merge pairs, the upper half deciding unless it is equal
    for (int span = 1; span < 128; span = span * 2) begin
      for (int i = 0; i + span < 128; i += 2 * span) begin
        greater[i] = greater[i+span] | (equal[i+span] & greater[i]);
        equal[i] = equal[i+span] & equal[i];
      end
    end
    return !a[NOTIONAL_W] && greater[0];
  endfunction

  // Follow the target through this cycle's writes; an order created in flight with the
  // same key replaces the target
  function automatic ord_rec_t follow(input ord_rec_t rec, input int stage, input order_write_t ow,
                                      input exec_write_t xw);
    ord_rec_t result;
    result = rec;
    if (stage <= int'(KEY_LAST) - 1 && rec.key_new[KEY_LAST-stage] && ow.valid && ow.allocate) begin
      result.switched = 1'b1;
      result.target = 1'b1;
      result.handle = ow.handle;
      result.copy.order = ow.row;
      result.copy.exec = '0;
    end else if (rec.target) begin
      result.copy = snoop(rec.copy, rec.handle, ow, xw);
    end
    return result;
  endfunction

endpackage
