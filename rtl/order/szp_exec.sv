// Execution report lane

module szp_exec
  import szp_pkg::*;
  import szp_order_pkg::*;
  import szp_order_lane_pkg::*;
#(
    parameter int unsigned NUM_HANDLES = 65536
) (
    input logic clk,
    input logic rst,

    szp_slot_if.unit slot,
    szp_lookup_if.user lookup,
    szp_ledger_if.unit ledger,
    szp_order_exec_if.exec link,
    szp_exec_delta_if.exec delta,

    // Anomaly flags of the report decided at L
    output logic [ANOMALY_W-1:0] anomaly,

    // Refused cancel of a live order, one cycle after L
    szp_recancel_if.order recancel
);
  localparam int unsigned INDEX_W = (NUM_HANDLES > 1) ? $clog2(NUM_HANDLES) : 1;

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
  logic [ORDER_LAST:1] accepts_next;
  logic [NOTIONAL_W-1:0] fill_product;
  exec_half_t settled_row;
  exe_rec_t to_stage4;
  exe_rec_t to_stage6;
  exe_rec_t to_stage7;
  exe_rec_t to_stage8;
  logic [EXEC_LAST:1][STAMP_W-1:0] launch;
  logic refused_live;

  assign of = link.order_fwd;
  assign link.exec_write = exec_write;

  // Take the order write only when the decision accepts its record
  always_comb begin
    order_write = link.order_write;
    order_write.valid = link.order_write.valid && ledger.ord_accept;
  end

  // Accept bits of the order lane by stage as they stand next cycle
  always_comb begin
    accepts_next = '0;
    accepts_next[STAGE_LEDGER+1] = of[STAGE_LEDGER].valid && ledger.ord_accept;
    for (int s = STAGE_LEDGER + 2; s <= int'(ORDER_LAST); s++) accepts_next[s] = of[s-1].accepted;
  end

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

  // View at stage 3
  szp_exec_view u_view (
      .ex          (ex),
      .of          (of),
      .order_write (order_write),
      .exec_write  (exec_write),
      .settled_row (settled_row),
      .fill_product(fill_product),
      .view        (to_stage4)
  );

  assign next[4] = to_stage4;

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

  // Products, releases and outcome variants at stages 5 to 7
  szp_exec_release u_release (
      .ex         (ex),
      .of         (of),
      .order_write(order_write),
      .exec_write (exec_write),
      .to_stage6  (to_stage6),
      .to_stage7  (to_stage7),
      .to_stage8  (to_stage8),
      .settled_row(settled_row)
  );

  // Settle each record with the accept at L as it is registered, so that every copy of the
  // lane that leaves this unit comes from a register
  assign next[6] = to_stage6;
  assign next[7] = to_stage7;
  assign next[8] = settle(to_stage8, 8, accepts_next);

  // Carry to L, settling the near request as its accept arrives
  always_comb begin
    // Each step reads only some fields of the state and the execution half
    /* verilator lint_off UNUSEDSIGNAL */
    order_state_t state;
    exec_half_t exec;
    /* verilator lint_on UNUSEDSIGNAL */
    logic written;
    logic current;
    logic covered;
    logic [QTY_W-1:0] fill_before;
    logic [QTY_W:0] reach;
    logic [QTY_W:0] quantity;
    logic [QTY_W-1:0] leaves;
    logic [QTY_W-1:0] leaves_filled;
    logic [2:0][1:0] exceeds_leaves;
    logic [2:0][1:0] done_unfilled;
    logic [2:0][1:0] done_filled;
    logic [2:0][QTY_W-1:0] filled_after;

    next[9] = track(settle(ex[8], 9, accepts_next), order_write, exec_write);
    next[10] = track(settle(ex[9], 10, accepts_next), order_write, exec_write);
    next[10].position_full = lookup.exe_position_full;
    next[10].apply = apply_of(next[10]);

    // Compare the report's quantity with both terms a cycle early, on the copy that L will
    // hold, so that no subtract or compare sits between the L register and the L outputs.
    state = derive(ex[9].copy.order, next[10].copy.exec);
    for (int t = 0; t < 2; t++) begin
      leaves = leaves_of(ex[9].copy.order.terms[t].quantity, state.filled, '0);
      leaves_filled = leaves_of(ex[9].copy.order.terms[t].quantity, state.filled, ex[9].quantity);
      exceeds_leaves[0][t] = ex[9].quantity > leaves;
      done_unfilled[0][t] = leaves == '0;
      done_filled[0][t] = leaves_filled == '0;
    end
    filled_after[0] = add_fill(state.filled, ex[9].quantity);

    // The order row written at L arrives late from the order table. Its terms are compared
    // directly with bounds formed from the fill alone, once for the fill of a current
    // execution half and once for none, and the row's generation picks one afterwards.
    exec = next[10].copy.exec;
    for (int f = 1; f <= 2; f++) begin
      fill_before = (f == 2) ? exec.filled : '0;
      reach = {1'b0, fill_before} + {1'b0, ex[9].quantity};
      for (int t = 0; t < 2; t++) begin
        quantity = {1'b0, order_write.row.terms[t].quantity};
        covered = quantity <= {1'b0, fill_before};
        done_unfilled[f][t] = covered;
        done_filled[f][t] = quantity <= reach;
        exceeds_leaves[f][t] = covered ? ex[9].quantity != '0 : quantity < reach;
      end
      filled_after[f] = add_fill(fill_before, ex[9].quantity);
    end
    current = exec.written && exec.generation == order_write.row.generation;
    written = order_write.valid && !order_write.allocate && order_write.handle == ex[9].handle;
    if (written) begin
      exceeds_leaves[0] = exceeds_leaves[current ? 2 : 1];
      done_unfilled[0] = done_unfilled[current ? 2 : 1];
      done_filled[0] = done_filled[current ? 2 : 1];
      filled_after[0] = filled_after[current ? 2 : 1];
    end
    next[10].exceeds_leaves = exceeds_leaves[0];
    next[10].done_unfilled = done_unfilled[0];
    next[10].done_filled = done_filled[0];
    next[10].filled_after = filled_after[0];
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
    delta.release_notional = ex[8].valid ? ex[8].released : '0;
    delta.release_qty = ex[8].valid ? POSITION_W'(ex[8].release_qty) : '0;
    delta.release_alt_on = '0;
    delta.release_alt_on[0] = ex[8].valid && ex[8].near_variant && ex[8].near_distance == 2'd1;
    delta.release_alt_on[1] = ex[8].valid && ex[8].near_variant && ex[8].near_distance == 2'd2;
    delta.release_notional_alt = delta.release_alt_on != '0 ? ex[8].alt_released : '0;
    delta.release_qty_alt = delta.release_alt_on != '0 ? POSITION_W'(ex[8].alt_release_qty) : '0;
  end

  assign delta.apply = ex[8].valid;
  assign delta.sell = ex[8].valid && ex[8].sell;
  assign delta.fill = ex[8].valid && ex[8].is_fill;
  assign delta.fill_qty = ex[8].valid ? ex[8].quantity : '0;
  assign delta.fill_notional = ex[8].valid ? ex[8].fill_notional : '0;
  assign delta.anomaly = (ex[8].valid || ex[8].malformed) ? ex[8].anomaly : '0;

  // Apply the report at L on the exact state
  szp_exec_apply u_apply (
      .ledger         (ex[10]),
      .exec_write     (exec_write),
      .free_valid     (link.free_valid),
      .free_session   (link.free_session),
      .free_coid      (link.free_coid),
      .free_handle    (link.free_handle),
      .free_generation(link.free_generation),
      .refused_live   (refused_live),
      .anomaly        (anomaly)
  );

  // Carry the launch stamp to L for the kill unit
  always_ff @(posedge clk) begin
    launch <= {launch[EXEC_LAST-1:1], slot.exe_launch};
  end

  // Report a refused cancel of a live order one cycle after L
  always_ff @(posedge clk) begin
    if (rst) begin
      recancel.valid <= 1'b0;
    end else begin
      recancel.valid <= refused_live;
    end
    recancel.cancel <= ex[EXEC_LAST].is_cancel_rejected;
    recancel.session <= link.free_session;
    recancel.account <= ex[EXEC_LAST].account;
    recancel.handle <= ex[EXEC_LAST].handle;
    recancel.generation <= link.free_generation;
    recancel.launch <= launch[EXEC_LAST];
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
      link.exec_fwd[s].near_open = (s >= 8) ? ex[s].near_open : '0;
      link.exec_fwd[s].writes = (s == EXEC_LAST) && ex[s].apply.writes;
      link.exec_fwd[s].write_term_select = (s == EXEC_LAST) && ex[s].apply.term_after;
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
