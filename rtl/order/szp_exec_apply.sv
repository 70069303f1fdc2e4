// Execution report applied at L

module szp_exec_apply
  import szp_pkg::*;
  import szp_order_pkg::*;
  import szp_order_lane_pkg::*;
(
    // Each step reads only some fields of the records
    /* verilator lint_off UNUSEDSIGNAL */
    input exe_rec_t ledger,
    /* verilator lint_on UNUSEDSIGNAL */
    output exec_write_t exec_write,
    output logic free_valid,
    output logic [SESSION_W-1:0] free_session,
    output logic [COID_W-1:0] free_coid,
    output logic [HANDLE_W-1:0] free_handle,
    output logic [GEN_W-1:0] free_generation,
    output logic refused_live,
    output logic [ANOMALY_W-1:0] anomaly
);
  // Apply the report at L on the exact state. Liveness, answers, term and the write bit
  // were formed at stage 9 on the same copy.
  always_comb begin
    order_half_t order;
    // Each step reads only some fields of the record
    /* verilator lint_off UNUSEDSIGNAL */
    order_state_t state;
    /* verilator lint_on UNUSEDSIGNAL */
    logic matched;
    logic live;
    logic filling;
    logic answers_replace;
    logic answers_cancel;
    logic term_after;
    logic done;
    logic replace_after;
    logic cancel_after;
    logic closed;
    exec_half_t row;

    order = ledger.copy.order;
    state = derive(order, ledger.copy.exec);
    matched = ledger.valid && ledger.matched && !ledger.reallocated;
    live = ledger.apply.live;
    filling = live && ledger.is_fill;
    answers_replace = ledger.apply.answers_replace;
    answers_cancel = ledger.apply.answers_cancel;
    term_after = ledger.apply.term_after;
    done = filling ? ledger.done_filled[term_after] : ledger.done_unfilled[term_after];
    replace_after = order.replace_request ^ state.replace_response ^ answers_replace;
    cancel_after = order.cancel_request ^ state.cancel_response ^ answers_cancel;
    closed = live && (ledger.is_close || (done && !replace_after && !cancel_after));

    row.written = 1'b1;
    row.generation = order.generation;
    row.term_select = term_after;
    row.replace_response = state.replace_response ^ answers_replace;
    row.cancel_response = state.cancel_response ^ answers_cancel;
    row.closed = closed;
    row.filled = filling ? ledger.filled_after : state.filled;
    row.reserve_seen = order.reserve_toggle;
    row.reserved = ledger.row.reserved;
    row.reserved_qty = ledger.row.reserved_qty;

    exec_write.valid = ledger.apply.writes;
    exec_write.handle = ledger.handle;
    exec_write.row = row;

    free_valid = closed;
    free_session = order.session;
    free_coid = order.coid;
    free_handle = ledger.handle;
    free_generation = order.generation;

    // A refusal that leaves the order live with no cancel pending
    refused_live = !closed && !cancel_after && (answers_cancel
        || (answers_replace && ledger.is_replace_rejected));

    anomaly = '0;
    if (ledger.valid) begin
      if (!matched) begin
        if (ledger.is_fill) anomaly[ANOMALY_UNATTRIBUTED] = 1'b1;
        else anomaly[ANOMALY_UNKNOWN] = 1'b1;
      end else if (!live) begin
        if (ledger.is_fill) anomaly[ANOMALY_LATE_FILL] = 1'b1;
        else anomaly[ANOMALY_UNEXPECTED] = 1'b1;
      end else if (ledger.is_fill && ledger.exceeds_leaves[state.term_select]) begin
        anomaly[ANOMALY_OVERFILL] = 1'b1;
      end else if ((ledger.is_replaced || ledger.is_replace_rejected) && !answers_replace) begin
        anomaly[ANOMALY_UNEXPECTED] = 1'b1;
      end else if (ledger.is_cancel_rejected && !answers_cancel) begin
        anomaly[ANOMALY_UNEXPECTED] = 1'b1;
      end
      if (ledger.is_fill && ledger.position_full) anomaly[ANOMALY_POSITION_FULL] = 1'b1;
    end
    if (ledger.malformed) anomaly[ANOMALY_MALFORMED] = 1'b1;
  end

endmodule
