// Execution report lane

module szp_exec
  import szp_pkg::*;
  import szp_order_pkg::*;
#(
    parameter int unsigned NUM_HANDLES = 65536
) (
    input logic clk,
    input logic rst,

    szp_slot_if.unit slot,
    szp_lookup_if.user lookup,
    szp_order_exec_if.exec link,
    szp_exec_delta_if.exec delta,

    // Anomaly flags of the report decided at L
    output logic [ANOMALY_W-1:0] anomaly
);
  localparam int unsigned INDEX_W = (NUM_HANDLES > 1) ? $clog2(NUM_HANDLES) : 1;

  // What a report does to its order on one view of it
  typedef struct packed {
    logic live;
    logic answers_replace;
    logic answers_cancel;
    logic changed;
    logic [ANOMALY_W-1:0] anomaly;
  } outcome_t;

  typedef struct {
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
    logic near;
    logic near_replace;
    logic [1:0] near_distance;
    terms_t near_terms;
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
  } exe_rec_t;

  // Each step reads only some fields of the record
  /* verilator lint_off UNUSEDSIGNAL */
  exe_rec_t ex[1:EXEC_LAST];
  /* verilator lint_on UNUSEDSIGNAL */
  exe_rec_t next[1:EXEC_LAST];
  exe_rec_t entry;
  // Each step reads only some fields of the record
  /* verilator lint_off UNUSEDSIGNAL */
  order_fwd_t of[1:ORDER_LAST];
  /* verilator lint_on UNUSEDSIGNAL */
  order_write_t order_write;
  exec_write_t exec_write;
  logic [NOTIONAL_W-1:0] fill_product;
  exec_half_t settled_row;

  assign of = link.order_fwd;
  assign order_write = link.order_write;
  assign exec_write = link.exec_write;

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

  // Take the near request's outcome once its accept is known
  function automatic exe_rec_t settle(input exe_rec_t rec, input int stage);
    exe_rec_t result;
    int unsigned at;
    result = rec;
    at = 32'(stage) + 32'(rec.near_distance);
    if (rec.near && at > STAGE_LEDGER) begin
      if (of[at].accepted) begin
        result.released = rec.alt_released;
        result.release_qty = rec.alt_release_qty;
        result.row.reserved = rec.alt_reserved;
        result.row.reserved_qty = rec.alt_reserved_qty;
        result.row.closed = rec.alt_closed;
      end
      result.near = 1'b0;
    end
    return result;
  endfunction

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

  // Decode the report
  always_comb begin
    entry = '{default: '0, choice: AFTER_KEEP, choice_accepted: AFTER_KEEP};
    entry.valid = slot.exe_valid && slot.exe_reason == REASON_NONE;
    entry.malformed = slot.exe_valid && slot.exe_reason != REASON_NONE;
    entry.session = slot.session;
    entry.handle = slot.exe.handle;
    entry.handle_ok = 32'(slot.exe.handle) < NUM_HANDLES;
    entry.generation = slot.exe.generation;
    entry.coid = slot.exe.coid;
    entry.account = slot.exe.account;
    entry.instrument = slot.exe.instrument;
    entry.report_sell = slot.exe.side == SIDE_SELL;
    entry.is_fill = slot.exe.msg_type == EXEC_FILL || slot.exe.msg_type == EXEC_PARTIAL_FILL;
    entry.is_close = slot.exe.msg_type == EXEC_CANCELLED || slot.exe.msg_type == EXEC_REJECTED;
    entry.is_replaced = slot.exe.msg_type == EXEC_REPLACED;
    entry.is_replace_rejected = slot.exe.msg_type == EXEC_REPLACE_REJECTED;
    entry.is_cancel_rejected = slot.exe.msg_type == EXEC_CANCEL_REJECTED;
    entry.quantity = slot.exe.last_qty;
    entry.price_magnitude = price_magnitude(slot.exe.last_price);
    for (int j = 1; j <= EXEC_LAST; j++) begin
      entry.ahead[j] = ex[j].valid && ex[j].handle == slot.exe.handle;
    end

    // Catch the write that the read misses
    if (order_write.valid && order_write.handle == slot.exe.handle) begin
      if (order_write.allocate) entry.reallocated = 1'b1;
      else entry.captured_order = 1'b1;
    end
    entry.capture_order = order_write.row;
    entry.captured_exec = exec_write.valid && exec_write.handle == slot.exe.handle;
    entry.capture_exec  = exec_write.row;
  end

  // Read both halves at S
  assign link.rd_en = entry.valid && entry.handle_ok;
  assign link.rd_handle = HANDLE_W'(report_index(entry.handle));

  // A handle out of range is not read, so the low bits suffice
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [INDEX_W-1:0] report_index(input logic [HANDLE_W-1:0] handle);
    return handle[INDEX_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Fill notional from stage 1
  szp_order_notional u_fill_notional (
      .clk     (clk),
      .price   (ex[1].price_magnitude),
      .quantity(ex[1].quantity),
      .product (fill_product)
  );

  // Form the copy at stage 1 and snoop through stage 2
  always_comb begin
    next[1] = entry;

    next[2] = ex[1];
    next[2].copy.order = ex[1].captured_order ? ex[1].capture_order : link.rd_order;
    next[2].copy.exec = ex[1].captured_exec ? ex[1].capture_exec : link.rd_exec;
    if (!ex[1].valid || !ex[1].handle_ok) next[2].copy = '0;
    next[2] = track(next[2], order_write, exec_write);

    next[3] = track(ex[2], order_write, exec_write);
  end

  // Build the view at stage 3
  always_comb begin
    exe_rec_t rec;
    order_half_t order;
    exec_half_t exec;
    exec_half_t exec_alt;
    // Each step reads only some fields of the record
    /* verilator lint_off UNUSEDSIGNAL */
    order_state_t state;
    order_state_t state_alt;
    exe_rec_t ahead_rec;
    /* verilator lint_on UNUSEDSIGNAL */
    logic identity;
    logic term_after;
    logic [2:0] distance;
    terms_t candidate_terms;
    outcome_t outcome;

    rec   = track(ex[3], order_write, exec_write);
    order = ex[3].copy.order;
    exec  = ex[3].copy.exec;

    // Take the newest pending execution row for the handle; a report four slots ahead
    // settles its closure in this cycle, once the replace ahead of it is decided
    exec_alt = exec;
    ahead_rec = ex[3];
    rec.split = 1'b0;
    for (int j = EXEC_LAST - 3; j >= 1; j--) begin
      if (ex[3].ahead[j] && ex[3+j].valid && ex[3+j].changed) begin
        ahead_rec = settle(ex[3+j], 3 + j);
        exec = (j == 4) ? settled_row : ahead_rec.row;
        exec_alt = exec;
        rec.split = 1'b0;
        if (j >= 5 && ahead_rec.near && 32'(3 + j) + 32'(ahead_rec.near_distance) == STAGE_LEDGER)
        begin
          exec_alt.closed = ahead_rec.alt_closed;
          exec_alt.reserved = ahead_rec.alt_reserved;
          exec_alt.reserved_qty = ahead_rec.alt_reserved_qty;
          rec.split = 1'b1;
        end
      end
    end
    state = derive(order, exec);
    state_alt = derive(order, exec_alt);

    // Find a replace of the handle four to seven slots ahead
    rec.candidate = 1'b0;
    distance = 3'd0;
    candidate_terms = '0;
    for (int j = 7; j >= 4; j--) begin
      if (of[3+j].valid && of[3+j].is_replace && of[3+j].target
          && of[3+j].handle == ex[3].handle) begin
        rec.candidate = 1'b1;
        distance = 3'(j);
        candidate_terms = of[3+j].terms;
      end
    end
    rec.candidate_distance = distance;

    // A report of the handle between the candidate and this one is in the copy by stage 5
    rec.candidate_behind = rec.candidate && distance == 3'd7 && ex[3].ahead[6] && ex[9].valid
        && ex[9].changed;

    // Find a replace or cancel of the handle one to three slots ahead, still undecided at
    // stage 8
    rec.near = 1'b0;
    rec.near_replace = 1'b0;
    rec.near_distance = 2'd0;
    rec.near_terms = '0;
    // A gate cancel can sit next to a client replace, and the replace takes precedence
    // because only it moves the reservation
    for (int j = NEAR_WINDOW; j >= 1; j--) begin
      if (of[3+j].valid && (of[3+j].is_replace || (of[3+j].is_cancel && !rec.near_replace))
          && of[3+j].target && of[3+j].session == ex[3].session
          && of[3+j].handle == ex[3].handle) begin
        rec.near = 1'b1;
        rec.near_replace = of[3+j].is_replace;
        rec.near_distance = 2'(j);
        rec.near_terms = of[3+j].is_replace ? of[3+j].terms : '0;
      end
    end

    // Match handle, generation, session, client order ID, account and instrument
    identity = order.generation == ex[3].generation && order.session == ex[3].session
        && order.coid == ex[3].coid && order.account == ex[3].account
        && order.instrument == ex[3].instrument;
    rec.matched = ex[3].valid && ex[3].handle_ok && !ex[3].reallocated && order.valid && identity;
    outcome = outcome_of(ex[3], rec.matched, state);
    rec.outcome_alt = outcome_of(ex[3], rec.matched, state_alt);
    rec.live = outcome.live;
    rec.answers_replace = outcome.answers_replace;
    rec.answers_cancel = outcome.answers_cancel;
    rec.changed = outcome.changed;
    rec.anomaly = outcome.anomaly;
    rec.sell = rec.matched ? order.sell : ex[3].report_sell;
    rec.replace_pending = state.replace_pending;
    rec.cancel_pending = state.cancel_pending;
    rec.filled = state.filled;

    // Terms after the report and the terms of a pending replace
    term_after = state.term_select ^ (rec.answers_replace && ex[3].is_replaced);
    rec.before_quantity = order.terms[state.term_select].quantity;
    rec.current_terms = order.terms[term_after];
    rec.pending_terms = state.replace_pending ? order.terms[!state.term_select] : candidate_terms;

    // Early row; filled, closed and reservations follow
    rec.row = exec;
    rec.row.written = 1'b1;
    rec.row.generation = order.generation;
    rec.row.term_select = term_after;
    rec.row.replace_response = state.replace_response ^ rec.answers_replace;
    rec.row.cancel_response = state.cancel_response ^ rec.answers_cancel;
    rec.row.filled = state.filled;

    rec.fill_notional = fill_product;
    next[4] = rec;
  end

  // Quantities and the reservation rule at stage 4
  always_comb begin
    exe_rec_t rec;
    logic [QTY_W-1:0] fill;
    logic [QTY_W-1:0] leaves_before;
    logic replace_after;
    logic cancel_after;
    exe_rec_t view;

    // Settle the view of a report ahead whose own replace or cancel is now decided
    view = ex[4];
    if (ex[4].split && of[11].accepted) begin
      view.live = ex[4].outcome_alt.live;
      view.answers_replace = ex[4].outcome_alt.answers_replace;
      view.answers_cancel = ex[4].outcome_alt.answers_cancel;
      view.changed = ex[4].outcome_alt.changed;
      view.anomaly = ex[4].outcome_alt.anomaly;
      view.row.replace_response = ex[4].row.replace_response ^ ex[4].answers_replace
          ^ ex[4].outcome_alt.answers_replace;
      view.row.cancel_response = ex[4].row.cancel_response ^ ex[4].answers_cancel
          ^ ex[4].outcome_alt.answers_cancel;
    end

    rec = track(view, order_write, exec_write);
    fill = (view.changed && view.is_fill) ? view.quantity : '0;
    leaves_before = leaves_of(view.before_quantity, view.filled, '0);
    rec.leaves_current = leaves_of(view.current_terms.quantity, view.filled, fill);
    rec.leaves_pending = leaves_of(view.pending_terms.quantity, view.filled, fill);
    rec.leaves_near = leaves_of(view.near_terms.quantity, view.filled, fill);
    rec.row.filled = add_fill(view.filled, fill);

    // Estimate closure; stage 7 refines it
    replace_after = view.replace_pending ^ view.answers_replace;
    cancel_after = view.cancel_pending ^ view.answers_cancel;
    rec.row.closed = view.live && (view.is_close
        || (rec.leaves_current == '0 && !replace_after && !cancel_after));

    if (view.live && view.is_fill && view.quantity > leaves_before) begin
      rec.anomaly[ANOMALY_OVERFILL] = 1'b1;
    end

    // Reservation rule without and with the candidate replace
    if (!view.changed) rec.choice = AFTER_KEEP;
    else if (view.is_fill) rec.choice = view.replace_pending ? AFTER_LARGER : AFTER_CURRENT;
    else if (view.is_close) rec.choice = AFTER_ZERO;
    else if (view.answers_replace) rec.choice = AFTER_CURRENT;
    else rec.choice = AFTER_KEEP;

    if (view.live && view.is_fill) rec.choice_accepted = AFTER_LARGER;
    else if (view.live && view.is_close) rec.choice_accepted = AFTER_ZERO;
    else rec.choice_accepted = AFTER_KEEP;

    next[5] = rec;
  end

  // Partial products and the reservation before the report at stage 5
  always_comb begin
    exe_rec_t rec;
    // Each step reads only some fields of the record
    /* verilator lint_off UNUSEDSIGNAL */
    order_state_t state;
    /* verilator lint_on UNUSEDSIGNAL */

    rec = track(ex[5], order_write, exec_write);
    rec.products_current = partial_products(ex[5].current_terms.magnitude, ex[5].leaves_current);
    rec.products_pending = partial_products(ex[5].pending_terms.magnitude, ex[5].leaves_pending);
    rec.products_near = partial_products(ex[5].near_terms.magnitude, ex[5].leaves_near);

    // Newest reservation: a pending report three to five slots ahead, else the copy
    state = derive(ex[5].copy.order, ex[5].copy.exec);
    rec.reserved_before = state.reserved;
    rec.reserved_qty_before = state.reserved_qty;
    for (int j = 5; j >= 3; j--) begin
      if (ex[5].ahead[j] && ex[5+j].valid && ex[5+j].changed) begin
        rec.reserved_before = settle(ex[5+j], 5 + j).row.reserved;
        rec.reserved_qty_before = settle(ex[5+j], 5 + j).row.reserved_qty;
      end
    end

    // Reservation left by the candidate replace
    rec.reserved_before_accepted = rec.reserved_before;
    rec.reserved_qty_before_accepted = rec.reserved_qty_before;
    for (int j = 4; j <= 7; j++) begin
      if (ex[5].candidate && !ex[5].candidate_behind && 32'(ex[5].candidate_distance) == j) begin
        rec.reserved_before_accepted = of[5+j].reserved_after;
        rec.reserved_qty_before_accepted = of[5+j].reserved_qty_after;
      end
    end
    next[6] = rec;
  end

  // Products and releases at stage 6
  always_comb begin
    exe_rec_t rec;
    rec = track(ex[6], order_write, exec_write);
    rec.product_current = product_sum(ex[6].products_current);
    rec.product_pending = product_sum(ex[6].products_pending);
    rec.product_near = product_sum(ex[6].products_near);
    rec.release_current = ex[6].reserved_before - product_sum(ex[6].products_current);
    rec.release_pending = ex[6].reserved_before - product_sum(ex[6].products_pending);
    rec.release_current_accepted = ex[6].reserved_before_accepted -
        product_sum(ex[6].products_current);
    rec.release_pending_accepted = ex[6].reserved_before_accepted -
        product_sum(ex[6].products_pending);
    next[7] = rec;
  end

  // Select the outcome at stage 7, once the candidate replace is decided
  always_comb begin
    exe_rec_t rec;
    logic accepted;
    logic current_larger;
    after_e choice;
    logic [NOTIONAL_W-1:0] prior;
    logic [QTY_W-1:0] prior_qty;
    logic [QTY_W-1:0] after_qty;
    logic replace_after;
    logic cancel_after;
    logic [NOTIONAL_W-1:0] near_prior;
    logic [QTY_W-1:0] near_prior_qty;
    logic [NOTIONAL_W-1:0] near_current;
    logic [NOTIONAL_W-1:0] near_pending;
    logic [QTY_W-1:0] near_after_qty;

    rec = track(ex[7], order_write, exec_write);
    accepted = 1'b0;
    for (int j = 4; j <= 7; j++) begin
      if (ex[7].candidate && 32'(ex[7].candidate_distance) == j && of[7+j].accepted) begin
        accepted = 1'b1;
      end
    end
    choice = accepted ? ex[7].choice_accepted : ex[7].choice;
    prior = accepted ? ex[7].reserved_before_accepted : ex[7].reserved_before;
    prior_qty = accepted ? ex[7].reserved_qty_before_accepted : ex[7].reserved_qty_before;
    current_larger = ex[7].product_current >= ex[7].product_pending;

    case (choice)
      AFTER_CURRENT: begin
        rec.released = accepted ? ex[7].release_current_accepted : ex[7].release_current;
      end
      AFTER_LARGER: begin
        if (current_larger) begin
          rec.released = accepted ? ex[7].release_current_accepted : ex[7].release_current;
        end else begin
          rec.released = accepted ? ex[7].release_pending_accepted : ex[7].release_pending;
        end
      end
      AFTER_ZERO: rec.released = prior;
      default: rec.released = '0;
    endcase
    rec.row.reserved = notional_after(choice, prior, ex[7].product_current, ex[7].product_pending);
    after_qty = quantity_after(choice, prior_qty, ex[7].leaves_current, ex[7].leaves_pending);
    rec.row.reserved_qty = after_qty;
    rec.release_qty = prior_qty - after_qty;
    rec.reserved_prior = prior;
    rec.reserved_qty_prior = prior_qty;

    // Refine closure with requests decided four or more slots ahead
    replace_after = ex[7].copy.order.replace_request ^ ex[7].row.replace_response;
    cancel_after = ex[7].copy.order.cancel_request ^ ex[7].row.cancel_response;
    rec.row.closed = ex[7].live && (ex[7].is_close
        || (ex[7].leaves_current == '0 && !replace_after && !cancel_after));
    settled_row = rec.row;

    // An accepted near request keeps a filled order open, because the venue cannot have
    // answered it yet, and a near replace also sets the reservation the report starts from
    near_prior = '0;
    near_prior_qty = '0;
    for (int j = 1; j <= NEAR_WINDOW; j++) begin
      if (32'(ex[7].near_distance) == j) begin
        near_prior = of[7+j].reserved_after;
        near_prior_qty = of[7+j].reserved_qty_after;
      end
    end
    near_current = near_prior - ex[7].product_current;
    near_pending = near_prior - ex[7].product_near;
    case (ex[7].choice_accepted)
      AFTER_LARGER: begin
        rec.alt_released = (ex[7].product_current >= ex[7].product_near) ? near_current
            : near_pending;
      end
      AFTER_ZERO: rec.alt_released = near_prior;
      default: rec.alt_released = '0;
    endcase
    rec.alt_reserved = notional_after(ex[7].choice_accepted, near_prior, ex[7].product_current,
                                      ex[7].product_near);
    near_after_qty = quantity_after(ex[7].choice_accepted, near_prior_qty, ex[7].leaves_current,
                                    ex[7].leaves_near);
    rec.alt_reserved_qty = near_after_qty;
    rec.alt_release_qty = near_prior_qty - near_after_qty;
    rec.alt_closed = ex[7].live && ex[7].is_close;
    rec.alt_prior = near_prior;
    rec.alt_prior_qty = near_prior_qty;

    // A near cancel changes only the closure
    if (!ex[7].near_replace) begin
      rec.alt_released = rec.released;
      rec.alt_release_qty = rec.release_qty;
      rec.alt_reserved = rec.row.reserved;
      rec.alt_reserved_qty = rec.row.reserved_qty;
      rec.alt_prior = prior;
      rec.alt_prior_qty = prior_qty;
    end
    next[8] = rec;
  end

  // Carry to L, settling the near request as its accept arrives
  always_comb begin
    next[9] = track(settle(ex[8], 8), order_write, exec_write);
    next[10] = track(settle(ex[9], 9), order_write, exec_write);
    next[10].position_full = lookup.exe_position_full;
  end

  // Advance the lane
  always_ff @(posedge clk) begin
    for (int s = 1; s <= EXEC_LAST; s++) begin
      ex[s] <= next[s];
      if (rst) begin
        ex[s].valid <= 1'b0;
        ex[s].malformed <= 1'b0;
        ex[s].changed <= 1'b0;
      end
    end
  end

  // Ledger change at stage 8, with the outcome of a replace one or two slots ahead
  always_comb begin
    exe_rec_t rec;
    rec = settle(ex[8], 8);
    delta.release_notional = ex[8].valid ? rec.released : '0;
    delta.release_qty = ex[8].valid ? POSITION_W'(rec.release_qty) : '0;
    delta.release_alt_on = '0;
    delta.release_alt_on[0] = ex[8].valid && rec.near && ex[8].near_replace
        && ex[8].near_distance == 2'd1;
    delta.release_alt_on[1] = ex[8].valid && rec.near && ex[8].near_replace
        && ex[8].near_distance == 2'd2;
    delta.release_notional_alt = delta.release_alt_on != '0 ? rec.alt_released : '0;
    delta.release_qty_alt = delta.release_alt_on != '0 ? POSITION_W'(rec.alt_release_qty) : '0;
  end

  assign delta.apply = ex[8].valid;
  assign delta.sell = ex[8].valid && ex[8].sell;
  assign delta.fill = ex[8].valid && ex[8].is_fill;
  assign delta.fill_qty = ex[8].valid ? ex[8].quantity : '0;
  assign delta.fill_notional = ex[8].valid ? ex[8].fill_notional : '0;
  assign delta.anomaly = (ex[8].valid || ex[8].malformed) ? ex[8].anomaly : '0;

  // Apply the report at L on the exact state
  always_comb begin
    exe_rec_t rec;
    order_half_t order;
    // Each step reads only some fields of the record
    /* verilator lint_off UNUSEDSIGNAL */
    order_state_t state;
    /* verilator lint_on UNUSEDSIGNAL */
    logic matched;
    logic live;
    logic [QTY_W-1:0] fill;
    logic answers_replace;
    logic answers_cancel;
    logic term_after;
    logic [QTY_W-1:0] leaves_before;
    logic [QTY_W-1:0] leaves_after;
    logic replace_after;
    logic cancel_after;
    logic closed;
    exec_half_t row;

    rec = settle(ex[10], 10);
    order = ex[10].copy.order;
    state = derive(order, ex[10].copy.exec);
    matched = ex[10].valid && ex[10].matched && !ex[10].reallocated;
    live = matched && state.live;
    fill = (live && ex[10].is_fill) ? ex[10].quantity : '0;
    answers_replace = live && (ex[10].is_replaced || ex[10].is_replace_rejected)
        && ex[10].replace_pending;
    answers_cancel = live && ex[10].is_cancel_rejected && ex[10].cancel_pending;
    term_after = state.term_select ^ (answers_replace && ex[10].is_replaced);
    leaves_before = leaves_of(order.terms[state.term_select].quantity, state.filled, '0);
    leaves_after = leaves_of(order.terms[term_after].quantity, state.filled, fill);
    replace_after = order.replace_request ^ state.replace_response ^ answers_replace;
    cancel_after = order.cancel_request ^ state.cancel_response ^ answers_cancel;
    closed = live && (ex[10].is_close || (leaves_after == '0 && !replace_after && !cancel_after));

    row.written = 1'b1;
    row.generation = order.generation;
    row.term_select = term_after;
    row.replace_response = state.replace_response ^ answers_replace;
    row.cancel_response = state.cancel_response ^ answers_cancel;
    row.closed = closed;
    row.filled = add_fill(state.filled, fill);
    row.reserve_seen = order.reserve_toggle;
    row.reserved = rec.row.reserved;
    row.reserved_qty = rec.row.reserved_qty;

    link.exec_write.valid = live && (ex[10].is_fill || ex[10].is_close || answers_replace
        || answers_cancel);
    link.exec_write.handle = ex[10].handle;
    link.exec_write.row = row;

    link.free_valid = closed;
    link.free_session = order.session;
    link.free_coid = order.coid;
    link.free_handle = ex[10].handle;
    link.free_generation = order.generation;

    anomaly = '0;
    if (ex[10].valid) begin
      if (!matched) begin
        if (ex[10].is_fill) anomaly[ANOMALY_UNATTRIBUTED] = 1'b1;
        else anomaly[ANOMALY_UNKNOWN] = 1'b1;
      end else if (!live) begin
        if (ex[10].is_fill) anomaly[ANOMALY_LATE_FILL] = 1'b1;
        else anomaly[ANOMALY_UNEXPECTED] = 1'b1;
      end else if (ex[10].is_fill && ex[10].quantity > leaves_before) begin
        anomaly[ANOMALY_OVERFILL] = 1'b1;
      end else if ((ex[10].is_replaced || ex[10].is_replace_rejected) && !answers_replace) begin
        anomaly[ANOMALY_UNEXPECTED] = 1'b1;
      end else if (ex[10].is_cancel_rejected && !answers_cancel) begin
        anomaly[ANOMALY_UNEXPECTED] = 1'b1;
      end
      if (ex[10].is_fill && ex[10].position_full) anomaly[ANOMALY_POSITION_FULL] = 1'b1;
    end
    if (ex[10].malformed) anomaly[ANOMALY_MALFORMED] = 1'b1;
  end

  // Publish the lane for the order table
  always_comb begin
    exe_rec_t rec;
    for (int s = 1; s <= EXEC_LAST; s++) begin
      rec = settle(ex[s], s);
      link.exec_fwd[s].valid = ex[s].valid;
      link.exec_fwd[s].session = ex[s].session;
      link.exec_fwd[s].handle = ex[s].handle;
      link.exec_fwd[s].generation = ex[s].generation;
      link.exec_fwd[s].changed = ex[s].valid && ex[s].changed;
      link.exec_fwd[s].row = rec.row;
      link.exec_fwd[s].near_open = s >= 8 && rec.near;
      link.exec_fwd[s].near_distance = ex[s].near_distance;
      link.exec_fwd[s].alt_closed = ex[s].alt_closed;
      link.exec_fwd[s].choice = ex[s].choice;
      link.exec_fwd[s].reserved_before = ex[s].reserved_before;
      link.exec_fwd[s].reserved_qty_before = ex[s].reserved_qty_before;
      link.exec_fwd[s].leaves_current = ex[s].leaves_current;
      link.exec_fwd[s].leaves_pending = ex[s].leaves_pending;
      link.exec_fwd[s].product_current = ex[s].product_current;
      link.exec_fwd[s].product_pending = ex[s].product_pending;
    end
  end

endmodule
