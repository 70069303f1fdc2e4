// Execution lane products, releases and outcome variants

module szp_exec_release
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
    output exe_rec_t to_stage6,
    output exe_rec_t to_stage7,
    output exe_rec_t to_stage8,
    output exec_half_t settled_row
);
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
        rec.reserved_before = ex[5+j].row.reserved;
        rec.reserved_qty_before = ex[5+j].row.reserved_qty;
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
    to_stage6 = rec;
  end

  // Products and releases at stage 6
  always_comb begin
    exe_rec_t rec;
    rec = track(ex[6], order_write, exec_write);
    rec.product_current = product_sum(ex[6].products_current);
    rec.product_pending = product_sum(ex[6].products_pending);
    rec.product_near = product_sum(ex[6].products_near);
    rec.release_current = release_of(ex[6].reserved_before, ex[6].products_current);
    rec.release_pending = release_of(ex[6].reserved_before, ex[6].products_pending);
    rec.release_current_accepted =
        release_of(ex[6].reserved_before_accepted, ex[6].products_current);
    rec.release_pending_accepted =
        release_of(ex[6].reserved_before_accepted, ex[6].products_pending);
    to_stage7 = rec;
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
    current_larger = at_least(ex[7].product_current, ex[7].product_pending);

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
    near_current = subtract_wide(near_prior, ex[7].product_current);
    near_pending = subtract_wide(near_prior, ex[7].product_near);
    case (ex[7].choice_accepted)
      AFTER_LARGER: begin
        rec.alt_released = at_least(ex[7].product_current, ex[7].product_near) ? near_current :
            near_pending;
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
    to_stage8 = rec;
  end

endmodule
