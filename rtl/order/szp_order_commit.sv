// Order lane writes and context at L

module szp_order_commit
  import szp_pkg::*;
  import szp_order_pkg::*;
  import szp_order_lane_pkg::*;
(
    // Each step reads only some fields of the records
    /* verilator lint_off UNUSEDSIGNAL */
    input ord_rec_t od[1:ORDER_LAST],
    input exec_fwd_t report,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic accept,
    input logic sweep_busy,
    input logic head_valid,
    input logic [HANDLE_W-1:0] head_handle,
    input logic [GEN_W-1:0] head_generation,

    output logic allocate,
    output order_write_t order_offer,
    output logic [1:0][PRICE_W-1:0] offer_price,
    output order_write_t order_write,
    output logic [HANDLE_W-1:0] ctx_handle,
    output logic [GEN_W-1:0] ctx_generation,
    output order_rec_t ctx_matched
);
  // Each step reads only some fields of the state
  /* verilator lint_off UNUSEDSIGNAL */
  order_state_t state_copy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic report_hit;
  logic term_select;
  logic current;
  logic reserve_seen;

  // Take the report of the same slot from the execution lane's registers. Its write bit and
  // term were formed at its stage 9 on the copy that L holds, and a row it writes carries the
  // order's generation and reservation toggle, so no part of its write at L is needed here.
  always_comb begin
    state_copy = derive(od[10].copy.order, od[10].copy.exec);
    report_hit = report.writes && od[10].exec_same;
    term_select = report_hit ? report.write_term_select : state_copy.term_select;
    current = report_hit || state_copy.current;
    reserve_seen = report_hit ? od[10].copy.order.reserve_toggle : od[10].copy.exec.reserve_seen;
  end

  // Write the order half
  always_comb begin
    // Each step reads only some fields of the record
    /* verilator lint_off UNUSEDSIGNAL */
    ord_rec_t rec;
    /* verilator lint_on UNUSEDSIGNAL */
    order_half_t row;
    logic request;

    rec = od[10];
    row = rec.copy.order;
    request = rec.valid && (rec.is_cancel || rec.is_replace) && rec.target;

    if (rec.is_new) begin
      row = '0;
      row.valid = 1'b1;
      row.generation = head_generation;
      row.session = rec.session;
      row.account = rec.account;
      row.instrument = rec.instrument;
      row.sell = rec.sell;
      row.coid = rec.coid;
      row.terms[0] = '{quantity: rec.quantity, magnitude: rec.magnitude};
      row.negative[0] = rec.negative;
      row.reserved = rec.product;
      row.reserved_qty = rec.quantity;
    end else if (rec.is_cancel) begin
      row.cancel_request = !row.cancel_request;
    end else begin
      row.terms[!term_select] = '{quantity: rec.quantity, magnitude: rec.magnitude};
      row.negative[!term_select] = rec.negative;
      row.replace_request = !row.replace_request;
      if (current) row.reserve_toggle = !reserve_seen;
      row.reserved = rec.reserved_after;
      row.reserved_qty = rec.reserved_qty_after;
    end

    allocate = rec.valid && rec.is_new && accept && head_valid;
    // Sign the held and the new prices before the terms are placed, so that the term of the
    // same slot's report, which arrives from the execution lane, only selects among them
    for (int t = 0; t < 2; t++) begin
      offer_price[t] = signed_of(rec.copy.order.negative[t], rec.copy.order.terms[t].magnitude);
    end
    if (rec.is_new) begin
      offer_price[0] = signed_of(rec.negative, rec.magnitude);
      offer_price[1] = '0;
    end else if (!rec.is_cancel) begin
      offer_price[!term_select] = signed_of(rec.negative, rec.magnitude);
    end

    order_offer.valid = !sweep_busy && ((rec.valid && rec.is_new) || request);
    order_offer.allocate = rec.is_new;
    order_offer.handle = rec.is_new ? head_handle : rec.handle;
    order_offer.row = row;
    order_write = order_offer;
    order_write.valid = order_offer.valid && accept;
  end

  // Decided order at L and the live order it matched
  always_comb begin
    // Each step reads only some fields of the row
    /* verilator lint_off UNUSEDSIGNAL */
    order_half_t order;
    /* verilator lint_on UNUSEDSIGNAL */
    logic matched;

    order = od[10].copy.order;
    matched = od[10].matched[{od[12].accepted, od[11].accepted}];

    ctx_handle = '0;
    ctx_generation = '0;
    if (od[10].valid && od[10].is_new) begin
      ctx_handle = head_handle;
      ctx_generation = head_generation;
    end else if (od[10].valid && matched) begin
      ctx_handle = od[10].handle;
      ctx_generation = order.generation;
    end

    ctx_matched = '0;
    if (od[10].valid && matched) begin
      ctx_matched.session = SESSION_FIELD_W'(order.session);
      ctx_matched.side = order.sell ? SIDE_SELL : SIDE_BUY;
      ctx_matched.coid = order.coid;
      ctx_matched.price = od[10].signed_price[term_select];
      ctx_matched.quantity = order.terms[term_select].quantity;
      ctx_matched.account = order.account;
      ctx_matched.instrument = order.instrument;
      ctx_matched.handle = od[10].handle;
      ctx_matched.generation = order.generation;
    end
  end

endmodule
