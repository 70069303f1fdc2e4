// Execution lane view at stage 3

module szp_exec_view
  import szp_pkg::*;
  import szp_order_pkg::*;
  import szp_order_lane_pkg::*;
(
    // Each step reads only some fields of the records
    /* verilator lint_off UNUSEDSIGNAL */
    input exe_rec_t ex[1:EXEC_LAST],
    input order_fwd_t of[1:ORDER_LAST],
    /* verilator lint_on UNUSEDSIGNAL */
    input order_write_t order_write,
    input exec_write_t exec_write,
    input exec_half_t settled_row,
    input logic [NOTIONAL_W-1:0] fill_product,
    output exe_rec_t view
);
  // Build the view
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

    rec = track(ex[3], order_write, exec_write);
    order = ex[3].copy.order;
    exec = ex[3].copy.exec;

    // Take the newest pending execution row for the handle; a report four slots ahead
    // settles its closure in this cycle, once the replace ahead of it is decided
    exec_alt = exec;
    ahead_rec = ex[3];
    rec.split = 1'b0;
    for (int j = EXEC_LAST - 3; j >= 1; j--) begin
      if (ex[3].ahead[j] && ex[3+j].valid && ex[3+j].changed) begin
        ahead_rec = ex[3+j];
        exec = (j == 4) ? settled_row : ahead_rec.row;
        exec_alt = exec;
        rec.split = 1'b0;
        for (int d = 1; d <= int'(NEAR_WINDOW); d++) begin
          if (j >= 5 && ahead_rec.near_open[d] && 32'(3 + j + d) == STAGE_LEDGER) begin
            exec_alt.closed = ahead_rec.alt_closed;
            rec.split = 1'b1;
            if (ahead_rec.near_variant && 32'(d) == 32'(ahead_rec.near_distance)) begin
              exec_alt.reserved = ahead_rec.alt_reserved;
              exec_alt.reserved_qty = ahead_rec.alt_reserved_qty;
            end
          end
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

    // Find replaces and cancels of the handle one to three slots ahead, still undecided at
    // stage 8. A gate cancel can sit beside a client request, so each keeps its own bit, and
    // only the replace carries a second reservation
    rec.near_variant = 1'b0;
    rec.near_replace = 1'b0;
    rec.near_distance = 2'd0;
    rec.near_terms = '0;
    rec.near_open = '0;
    for (int j = NEAR_WINDOW; j >= 1; j--) begin
      if (of[3+j].valid && (of[3+j].is_replace || of[3+j].is_cancel) && of[3+j].target
          && of[3+j].session == ex[3].session && of[3+j].handle == ex[3].handle) begin
        rec.near_open[j] = 1'b1;
        if (of[3+j].is_replace) begin
          rec.near_variant = 1'b1;
          rec.near_replace = 1'b1;
          rec.near_distance = 2'(j);
          rec.near_terms = of[3+j].terms;
        end
      end
    end

    // Match handle, generation, session, client order ID, account, instrument and side
    identity = order.generation == ex[3].generation && order.session == ex[3].session
        && order.coid == ex[3].coid && order.account == ex[3].account
        && order.instrument == ex[3].instrument && order.sell == ex[3].report_sell;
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
    view = rec;
  end

endmodule
