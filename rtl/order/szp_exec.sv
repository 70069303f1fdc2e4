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
    exec_half_t row;
    logic [ANOMALY_W-1:0] anomaly;

    // Quantities at stage 4
    logic [QTY_W-1:0] leaves_current;
    logic [QTY_W-1:0] leaves_pending;
    after_e choice;
    after_e choice_accepted;

    // Products and reservations
    logic [7:0][31:0] products_current;
    logic [7:0][31:0] products_pending;
    logic [NOTIONAL_W-1:0] reserved_before;
    logic [QTY_W-1:0] reserved_qty_before;
    logic [NOTIONAL_W-1:0] reserved_before_accepted;
    logic [QTY_W-1:0] reserved_qty_before_accepted;
    logic [NOTIONAL_W-1:0] product_current;
    logic [NOTIONAL_W-1:0] product_pending;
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
    // Each step reads only some fields of the record
    /* verilator lint_off UNUSEDSIGNAL */
    order_state_t state;
    /* verilator lint_on UNUSEDSIGNAL */
    logic identity;
    logic term_after;
    logic [2:0] distance;
    terms_t candidate_terms;

    rec   = track(ex[3], order_write, exec_write);
    order = ex[3].copy.order;
    exec  = ex[3].copy.exec;

    // Take the newest pending execution row for the handle; a report four slots ahead
    // settles its closure in this cycle, once the replace ahead of it is decided
    for (int j = EXEC_LAST - 3; j >= 1; j--) begin
      if (ex[3].ahead[j] && ex[3+j].valid && ex[3+j].changed) begin
        exec = (j == 4) ? settled_row : ex[3+j].row;
      end
    end
    state = derive(order, exec);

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

    // Match handle, generation, session, client order ID, account and instrument
    identity = order.generation == ex[3].generation && order.session == ex[3].session
        && order.coid == ex[3].coid && order.account == ex[3].account
        && order.instrument == ex[3].instrument;
    rec.matched = ex[3].valid && ex[3].handle_ok && !ex[3].reallocated && order.valid && identity;
    rec.live = rec.matched && state.live;
    rec.sell = rec.matched ? order.sell : ex[3].report_sell;
    rec.replace_pending = state.replace_pending;
    rec.cancel_pending = state.cancel_pending;
    rec.answers_replace = rec.live && (ex[3].is_replaced || ex[3].is_replace_rejected)
        && state.replace_pending;
    rec.answers_cancel = rec.live && ex[3].is_cancel_rejected && state.cancel_pending;
    rec.changed = rec.live && (ex[3].is_fill || ex[3].is_close || rec.answers_replace
        || rec.answers_cancel);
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

    // Flag the report
    rec.anomaly = '0;
    if (ex[3].valid) begin
      if (!rec.matched) begin
        if (ex[3].is_fill) rec.anomaly[ANOMALY_UNATTRIBUTED] = 1'b1;
        else rec.anomaly[ANOMALY_UNKNOWN] = 1'b1;
      end else if (!rec.live) begin
        if (ex[3].is_fill) rec.anomaly[ANOMALY_LATE_FILL] = 1'b1;
        else rec.anomaly[ANOMALY_UNEXPECTED] = 1'b1;
      end else if ((ex[3].is_replaced || ex[3].is_replace_rejected) && !state.replace_pending) begin
        rec.anomaly[ANOMALY_UNEXPECTED] = 1'b1;
      end else if (ex[3].is_cancel_rejected && !state.cancel_pending) begin
        rec.anomaly[ANOMALY_UNEXPECTED] = 1'b1;
      end
    end
    if (ex[3].malformed) rec.anomaly[ANOMALY_MALFORMED] = 1'b1;
    if (!ex[3].valid) rec.changed = 1'b0;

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

    rec = track(ex[4], order_write, exec_write);
    fill = (ex[4].changed && ex[4].is_fill) ? ex[4].quantity : '0;
    leaves_before = leaves_of(ex[4].before_quantity, ex[4].filled, '0);
    rec.leaves_current = leaves_of(ex[4].current_terms.quantity, ex[4].filled, fill);
    rec.leaves_pending = leaves_of(ex[4].pending_terms.quantity, ex[4].filled, fill);
    rec.row.filled = add_fill(ex[4].filled, fill);

    // Estimate closure; stage 7 refines it
    replace_after = ex[4].replace_pending ^ ex[4].answers_replace;
    cancel_after = ex[4].cancel_pending ^ ex[4].answers_cancel;
    rec.row.closed = ex[4].live && (ex[4].is_close
        || (rec.leaves_current == '0 && !replace_after && !cancel_after));

    if (ex[4].live && ex[4].is_fill && ex[4].quantity > leaves_before) begin
      rec.anomaly[ANOMALY_OVERFILL] = 1'b1;
    end

    // Reservation rule without and with the candidate replace
    if (!ex[4].changed) rec.choice = AFTER_KEEP;
    else if (ex[4].is_fill) rec.choice = ex[4].replace_pending ? AFTER_LARGER : AFTER_CURRENT;
    else if (ex[4].is_close) rec.choice = AFTER_ZERO;
    else if (ex[4].answers_replace) rec.choice = AFTER_CURRENT;
    else rec.choice = AFTER_KEEP;

    if (ex[4].live && ex[4].is_fill) rec.choice_accepted = AFTER_LARGER;
    else if (ex[4].live && ex[4].is_close) rec.choice_accepted = AFTER_ZERO;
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

    // Newest reservation: a pending report three to five slots ahead, else the copy
    state = derive(ex[5].copy.order, ex[5].copy.exec);
    rec.reserved_before = state.reserved;
    rec.reserved_qty_before = state.reserved_qty;
    for (int j = 5; j >= 3; j--) begin
      if (ex[5].ahead[j] && ex[5+j].valid && ex[5+j].changed) begin
        rec.reserved_before = ex[5+j].row.reserved;
        rec.reserved_qty_before = ex[5+j].row.reserved_qty;
      end
    end

    // Reservation left by the candidate replace
    rec.reserved_before_accepted = rec.reserved_before;
    rec.reserved_qty_before_accepted = rec.reserved_qty_before;
    for (int j = 4; j <= 7; j++) begin
      if (ex[5].candidate && 32'(ex[5].candidate_distance) == j) begin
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
    next[8] = rec;
  end

  // Carry to L
  always_comb begin
    next[9] = track(ex[8], order_write, exec_write);
    next[10] = track(ex[9], order_write, exec_write);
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

  // Ledger change at stage 8
  assign delta.apply = ex[8].valid;
  assign delta.sell = ex[8].valid && ex[8].sell;
  assign delta.release_notional = ex[8].valid ? ex[8].released : '0;
  assign delta.release_qty = ex[8].valid ? POSITION_W'(ex[8].release_qty) : '0;
  assign delta.fill = ex[8].valid && ex[8].is_fill;
  assign delta.fill_qty = ex[8].valid ? ex[8].quantity : '0;
  assign delta.fill_notional = ex[8].valid ? ex[8].fill_notional : '0;
  assign delta.anomaly = (ex[8].valid || ex[8].malformed) ? ex[8].anomaly : '0;

  // Apply the report at L on the exact state
  always_comb begin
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
    row.reserved = ex[10].row.reserved;
    row.reserved_qty = ex[10].row.reserved_qty;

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
    for (int s = 1; s <= EXEC_LAST; s++) begin
      link.exec_fwd[s].valid = ex[s].valid;
      link.exec_fwd[s].session = ex[s].session;
      link.exec_fwd[s].handle = ex[s].handle;
      link.exec_fwd[s].generation = ex[s].generation;
      link.exec_fwd[s].changed = ex[s].valid && ex[s].changed;
      link.exec_fwd[s].row = ex[s].row;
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
