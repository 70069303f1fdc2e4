// Order lane verdicts at stage 8

module szp_order_verdict
  import szp_pkg::*;
  import szp_order_pkg::*;
  import szp_order_lane_pkg::*;
#(
    parameter int unsigned NUM_HANDLES = 65536,
    localparam int unsigned COUNT_W = $clog2(NUM_HANDLES + 1)
) (
    // Each step reads only some fields of the records
    /* verilator lint_off UNUSEDSIGNAL */
    input ord_rec_t od[1:ORDER_LAST],
    input exec_fwd_t xf[1:EXEC_LAST],
    /* verilator lint_on UNUSEDSIGNAL */
    input order_write_t order_write,
    input exec_write_t exec_write,
    input logic [COUNT_W-1:0] available,
    output ord_rec_t to_stage9
);
  // Verdict for each outcome of the two slots ahead
  always_comb begin
    // Each step reads only some fields of the record
    /* verilator lint_off UNUSEDSIGNAL */
    ord_rec_t rec;
    /* verilator lint_on UNUSEDSIGNAL */
    order_half_t order;
    exec_half_t exec;
    // Each step reads only some fields of the record
    /* verilator lint_off UNUSEDSIGNAL */
    order_state_t state;
    /* verilator lint_on UNUSEDSIGNAL */
    logic identity;
    logic live;
    logic mismatch;
    logic cancel_pending;
    logic [1:0] cancel_ahead;
    reason_e reason;
    logic [1:0] need;
    logic new_two_ahead;
    logic new_one_ahead;

    rec   = follow(od[8], 8, order_write, exec_write);
    order = od[8].copy.order;
    if (od[8].gate) begin
      identity = order.generation == od[8].lookup_generation;
    end else begin
      identity = order.session == od[8].session && order.coid == od[8].coid
          && (od[8].switched || order.generation == od[8].lookup_generation);
    end
    mismatch = !od[8].gate && (order.account != od[8].account
        || order.instrument != od[8].instrument || order.sell != od[8].sell || !od[8].side_ok);

    // Cancels of the order one and two slots ahead, still undecided
    for (int k = 0; k < 2; k++) begin
      cancel_ahead[k] = od[9+k].valid && od[9+k].is_cancel && od[9+k].target
          && od[9+k].handle == od[8].handle && !od[8].switched;
    end

    new_two_ahead = od[10].valid && od[10].is_new;
    new_one_ahead = od[9].valid && od[9].is_new;
    rec.depends   = cancel_ahead != '0;
    for (int c = 0; c < 4; c++) begin
      // A report ahead whose own replace or cancel is undecided closes the order only
      // when that request is rejected
      exec = od[8].copy.exec;
      for (int j = 2; j >= 0; j--) begin
        if (od[8].ahead[j] && !od[8].switched && xf[8+j].changed) begin
          exec = xf[8+j].row;
          for (int d = 1; d <= int'(NEAR_WINDOW); d++) begin
            if (xf[8+j].near_open[d] && ((j + d == 1 && c[0]) || (j + d == 2 && c[1]))) begin
              exec.closed = xf[8+j].alt_closed;
              rec.depends = 1'b1;
            end
          end
        end
      end
      state = derive(order, exec);
      live = od[8].target && order.valid && identity && state.live;
      cancel_pending = state.cancel_pending || (c[0] && cancel_ahead[0])
          || (c[1] && cancel_ahead[1]);

      reason = REASON_NONE;
      if (od[8].is_new) begin
        if (live) reason = REASON_DUPLICATE_COID;
      end else if (od[8].is_cancel) begin
        if (!live) reason = REASON_UNKNOWN_ORDER;
        else if (mismatch) reason = REASON_ORDER_MISMATCH;
        else if (cancel_pending) reason = REASON_CANCEL_PENDING;
      end else if (od[8].is_replace) begin
        if (!live) reason = REASON_UNKNOWN_ORDER;
        else if (mismatch) reason = REASON_ORDER_MISMATCH;
        else if (cancel_pending) reason = REASON_CANCEL_PENDING;
        else if (state.replace_pending) reason = REASON_REPLACE_PENDING;
        else if (od[8].quantity <= state.filled) reason = REASON_QTY_BELOW_FILLED;
      end

      // Handle capacity
      need = 2'd1 + 2'(c[1] && new_two_ahead) + 2'(c[0] && new_one_ahead);
      if (reason == REASON_NONE && od[8].is_new && available < COUNT_W'(need)) begin
        reason = REASON_CAPACITY_ORDERS;
      end
      rec.matched[c] = od[8].valid && live;
      rec.reasons[c] = od[8].valid ? reason : REASON_NONE;
    end
    to_stage9 = rec;
  end

endmodule
