// Order lane reservation change at stage 7

module szp_order_reserve
  import szp_pkg::*;
  import szp_order_pkg::*;
  import szp_order_lane_pkg::*;
(
    // Each step reads only some fields of the records
    /* verilator lint_off UNUSEDSIGNAL */
    input ord_rec_t od[1:ORDER_LAST],
    input exec_fwd_t xf[1:EXEC_LAST],
    /* verilator lint_on UNUSEDSIGNAL */
    input order_write_t order_write,
    input exec_write_t exec_write,
    output ord_rec_t to_stage8
);
  always_comb begin
    // Each step reads only some fields of the record
    /* verilator lint_off UNUSEDSIGNAL */
    ord_rec_t rec;
    /* verilator lint_on UNUSEDSIGNAL */
    // Each step reads only some fields of the record
    /* verilator lint_off UNUSEDSIGNAL */
    order_state_t state;
    /* verilator lint_on UNUSEDSIGNAL */
    // Each step reads only some fields of the record
    /* verilator lint_off UNUSEDSIGNAL */
    exec_fwd_t same;
    /* verilator lint_on UNUSEDSIGNAL */
    logic same_slot;
    logic [NOTIONAL_W:0] unfilled;
    logic [NOTIONAL_W-1:0] previous;
    logic [QTY_W-1:0] previous_qty;
    logic [NOTIONAL_W-1:0] change_previous;
    logic [NOTIONAL_W-1:0] change_current;
    logic [NOTIONAL_W-1:0] change_pending;
    logic [NOTIONAL_W-1:0] change_fresh;
    logic [NOTIONAL_W-1:0] change;
    logic increase;
    logic increase_previous;
    logic increase_current;
    logic increase_pending;
    logic increase_fresh;
    logic [NOTIONAL_W-1:0] new_notional;
    logic [NOTIONAL_W-1:0] prior;
    logic [QTY_W-1:0] prior_qty;
    logic [QTY_W-1:0] new_leaves;
    logic [QTY_W-1:0] same_qty;
    logic [QTY_W:0] qty_previous;
    logic [QTY_W:0] qty_same;
    logic [QTY_W:0] qty_current;
    logic [QTY_W:0] qty_pending;
    logic [QTY_W:0] qty_change;
    logic qty_increase;

    rec = follow(od[7], 7, order_write, exec_write);

    // Reservation before the slot: a report one to three slots ahead, else the copy
    state = derive(od[7].copy.order, od[7].copy.exec);
    previous = state.reserved;
    previous_qty = state.reserved_qty;
    for (int j = 3; j >= 1; j--) begin
      if (od[7].reserve_from[j]) begin
        previous = xf[7+j].row.reserved;
        previous_qty = xf[7+j].row.reserved_qty;
      end
    end

    // Candidate changes for each outcome of the report in the same slot. The new notional
    // less the filled notional was formed at stage 6, so each change is one subtract, and
    // its increase test is a compare beside it rather than a zero test after it.
    unfilled = od[7].unfilled_notional;
    change_previous = subtract_wide(unfilled[NOTIONAL_W-1:0], previous);
    change_current = subtract_wide(unfilled[NOTIONAL_W-1:0], xf[7].product_current);
    change_pending = subtract_wide(unfilled[NOTIONAL_W-1:0], xf[7].product_pending);
    change_fresh = subtract_wide(od[7].product, previous);
    increase_previous = greater_of(unfilled, previous);
    increase_current = greater_of(unfilled, xf[7].product_current);
    increase_pending = greater_of(unfilled, xf[7].product_pending);
    increase_fresh = greater_of({1'b0, od[7].product}, previous);

    same = xf[7];
    same_slot = od[7].reserve_from[0];
    new_notional = od[7].switched ? od[7].product : unfilled[NOTIONAL_W-1:0];

    // Pick one candidate
    change = change_previous;
    increase = increase_previous;
    prior = previous;
    prior_qty = previous_qty;
    if (od[7].switched) begin
      change   = change_fresh;
      increase = increase_fresh;
    end else if (same_slot) begin
      prior = notional_after(od[7].same_choice, same.reserved_before, same.product_current,
                             same.product_pending);
      prior_qty = quantity_after(od[7].same_choice, same.reserved_qty_before,
                                 same.leaves_current, same.leaves_pending);
      case (od[7].same_choice)
        AFTER_CURRENT: begin
          change   = change_current;
          increase = increase_current;
        end
        AFTER_LARGER: begin
          if (at_least(same.product_current, same.product_pending)) begin
            change   = change_current;
            increase = increase_current;
          end else begin
            change   = change_pending;
            increase = increase_pending;
          end
        end
        default: begin
          change   = change_previous;
          increase = increase_previous;
        end
      endcase
    end

    // Quantities use the cumulative fill of stage 5
    new_leaves = leaves_of(od[7].quantity, od[7].switched ? '0 : od[7].filled, '0);

    // Subtract every prior quantity that the report of the slot can leave, and pick one
    same_qty = (od[7].same_choice == AFTER_KEEP) ? same.reserved_qty_before : '0;
    qty_previous = {1'b0, new_leaves} - {1'b0, previous_qty};
    qty_same = {1'b0, new_leaves} - {1'b0, same_qty};
    qty_current = {1'b0, new_leaves} - {1'b0, same.leaves_current};
    qty_pending = {1'b0, new_leaves} - {1'b0, same.leaves_pending};
    qty_change = qty_previous;
    if (!od[7].switched && same_slot) begin
      case (od[7].same_choice)
        AFTER_CURRENT: qty_change = qty_current;
        AFTER_LARGER: begin
          qty_change = (same.leaves_current >= same.leaves_pending) ? qty_current : qty_pending;
        end
        default: qty_change = qty_same;
      endcase
    end
    qty_increase = !qty_change[QTY_W] && qty_change[QTY_W-1:0] != '0;

    rec.risk_check = 1'b0;
    rec.reserve_delta = '0;
    rec.qty_delta = '0;
    rec.reserved_after = prior;
    rec.reserved_qty_after = prior_qty;
    if (od[7].valid && od[7].is_new) begin
      rec.risk_check = 1'b1;
      rec.reserve_delta = od[7].product;
      rec.qty_delta = od[7].quantity;
      rec.reserved_after = od[7].product;
      rec.reserved_qty_after = od[7].quantity;
    end else if (od[7].valid && od[7].is_replace) begin
      if (increase) begin
        rec.reserve_delta  = change;
        rec.reserved_after = new_notional;
      end
      if (qty_increase) begin
        rec.qty_delta = qty_change[QTY_W-1:0];
        rec.reserved_qty_after = new_leaves;
      end
      rec.risk_check = increase || qty_increase;
    end
    to_stage8 = rec;
  end

endmodule
