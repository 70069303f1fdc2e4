// Order state table and order lane

module szp_order_table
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
    szp_order_exec_if.table_port link,
    szp_verdict_if.checker_port verdict,
    szp_order_ctx_if.order_table ctx,
    szp_hash_update_if.order_table hash_update,
    szp_readback_if.responder readback,

    output logic init_busy
);
  localparam int unsigned INDEX_W = (NUM_HANDLES > 1) ? $clog2(NUM_HANDLES) : 1;
  localparam int unsigned COUNT_W = $clog2(NUM_HANDLES + 1);

  // Each step reads only some fields of the records
  /* verilator lint_off UNUSEDSIGNAL */
  ord_rec_t od[1:ORDER_LAST];
  exec_fwd_t xf[1:EXEC_LAST];
  /* verilator lint_on UNUSEDSIGNAL */
  ord_rec_t next[1:ORDER_LAST];
  ord_rec_t entry;
  order_write_t order_offer;
  logic [1:0][PRICE_W-1:0] offer_price;
  order_write_t order_write;
  exec_write_t exec_write;

  logic [NOTIONAL_W-1:0] new_product;
  logic [COUNT_W-1:0] available;
  logic head_valid;
  logic [HANDLE_W-1:0] head_handle;
  logic [GEN_W-1:0] head_generation;
  logic allocate;

  logic sweep_busy;
  logic order_rd_en;
  logic [INDEX_W-1:0] order_rd_index;
  order_half_t order_rd_order;
  exec_half_t order_rd_exec;
  logic coid_target;
  ord_rec_t to_stage8;
  ord_rec_t to_stage9;
  logic [HANDLE_W-1:0] ctx_handle;
  logic [GEN_W-1:0] ctx_generation;
  order_rec_t ctx_matched;

  assign xf = link.exec_fwd;
  assign exec_write = link.exec_write;

  // Handles below NUM_HANDLES need only the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [INDEX_W-1:0] index_of(input logic [HANDLE_W-1:0] handle);
    return handle[INDEX_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Order half and execution half
  szp_order_store #(
      .NUM_HANDLES(NUM_HANDLES)
  ) u_store (
      .clk           (clk),
      .rst           (rst),
      .order_rd_en   (order_rd_en),
      .order_rd_index(order_rd_index),
      .order_rd_order(order_rd_order),
      .order_rd_exec (order_rd_exec),
      .exec_rd_en    (link.rd_en),
      .exec_rd_index (index_of(link.rd_handle)),
      .exec_rd_order (link.rd_order),
      .exec_rd_exec  (link.rd_exec),
      .order_write   (order_write),
      .exec_write    (exec_write),
      .busy          (sweep_busy)
  );

  assign init_busy = sweep_busy;

  // Handles
  szp_order_free_list #(
      .NUM_HANDLES(NUM_HANDLES)
  ) u_free_list (
      .clk            (clk),
      .rst            (rst),
      .push           (link.free_valid),
      .push_handle    (link.free_handle),
      .push_generation(link.free_generation + 1'b1),
      .pop            (allocate),
      .head_valid     (head_valid),
      .head_handle    (head_handle),
      .head_generation(head_generation),
      .available      (available)
  );

  // Decode the order record
  always_comb begin
    entry = '{default: '0, same_choice: AFTER_KEEP};
    entry.valid = slot.ord_valid && slot.ord_reason == REASON_NONE;
    entry.readback = slot.rb_valid && !slot.ord_valid
        && slot.rb_table == readback.TABLE_ORDER_STATE;
    entry.is_new = slot.ord.msg_type == TYPE_NEW;
    entry.is_cancel = slot.ord.msg_type == TYPE_CANCEL;
    entry.is_replace = slot.ord.msg_type == TYPE_REPLACE;
    entry.gate = entry.is_cancel && slot.ord.flags[FLAG_GATE_CANCEL];
    entry.session = slot.session;
    entry.coid = slot.ord.coid;
    entry.account = slot.ord.account;
    entry.instrument = slot.ord.instrument;
    entry.sell = slot.ord.side == SIDE_SELL;
    entry.side_ok = slot.ord.side == SIDE_BUY || slot.ord.side == SIDE_SELL;
    entry.quantity = slot.ord.quantity;
    entry.magnitude = price_magnitude(slot.ord.price);
    entry.negative = slot.ord.price[PRICE_W-1];
    for (int j = 1; j <= int'(KEY_LAST); j++) begin
      entry.key_new[j] = od[j].valid && od[j].is_new && od[j].session == slot.session
          && od[j].coid == slot.ord.coid;
    end
    if (!entry.valid || entry.gate) entry.key_new = '0;

    // A gate cancel names its order by handle and generation
    if (entry.valid && entry.gate) begin
      entry.target = 32'(slot.ord.handle) < NUM_HANDLES;
      entry.handle = slot.ord.handle;
      entry.lookup_generation = slot.ord.generation;
    end
    if (entry.readback) begin
      entry.target = 32'(slot.rb_index) < NUM_HANDLES;
      entry.handle = HANDLE_W'(slot.rb_index);
    end
  end

  // New order notional from stage 1
  szp_order_notional u_new_notional (
      .clk     (clk),
      .price   (od[1].magnitude),
      .quantity(od[1].quantity),
      .product (new_product)
  );

  // Present the target's read at stage 2 for the tiles to read at stage 3. The lookup gives
  // its COID handle a cycle ahead, before the hit is known, so every keyed record reads and
  // stage 3 keeps the row only on a hit. A write at L in stage 2 is forwarded by the RAM, and
  // one in stage 3 is captured below as before.
  always_comb begin
    order_rd_en = 1'b0;
    order_rd_index = index_of(od[2].handle);
    if (od[2].readback || (od[2].valid && od[2].gate)) begin
      order_rd_en = od[2].target;
    end else if (od[2].valid && !od[2].switched) begin
      order_rd_en = 32'(lookup.ord_coid_handle_ahead) < NUM_HANDLES;
      order_rd_index = index_of(lookup.ord_coid_handle_ahead);
    end
  end

  // Take the lookup hit at stage 3
  assign coid_target = lookup.ord_coid_hit && 32'(lookup.ord_coid_handle) < NUM_HANDLES;

  // Stages 0 to 4: find the target and form its copy
  always_comb begin
    // Each step reads only some fields of the record
    /* verilator lint_off UNUSEDSIGNAL */
    ord_rec_t rec;
    order_state_t state;
    /* verilator lint_on UNUSEDSIGNAL */
    next[1] = follow(entry, 0, order_write, exec_write);
    next[2] = follow(od[1], 1, order_write, exec_write);
    next[3] = follow(od[2], 2, order_write, exec_write);

    // Take the lookup result and catch the write that the read misses
    rec = od[3];
    rec.product = new_product;
    if (od[3].valid && !od[3].switched && !od[3].gate) begin
      rec.target = coid_target;
      rec.handle = lookup.ord_coid_handle;
      rec.lookup_generation = lookup.ord_coid_generation;
    end
    rec.captured_order = order_write.valid && order_write.handle == rec.handle;
    rec.capture_order  = order_write.row;
    rec.captured_exec  = exec_write.valid && exec_write.handle == rec.handle;
    rec.capture_exec   = exec_write.row;
    if (rec.switched) begin
      rec.captured_order = 1'b0;
      rec.captured_exec  = 1'b0;
    end
    next[4] = follow(rec, 3, order_write, exec_write);
    if (next[4].switched) begin
      next[4].captured_order = 1'b0;
      next[4].captured_exec  = 1'b0;
    end

    // Form the copy from the read data
    rec = od[4];
    if (od[4].target && !od[4].switched) begin
      rec.copy.order = od[4].captured_order ? od[4].capture_order : order_rd_order;
      rec.copy.exec  = od[4].captured_exec ? od[4].capture_exec : order_rd_exec;
    end
    if (!od[4].target) rec.copy = '0;
    for (int j = 0; j <= int'(AHEAD_LAST); j++) begin
      rec.ahead[j] = xf[4+j].valid && xf[4+j].handle == od[4].handle && !od[4].switched;
    end
    next[5] = follow(rec, 4, order_write, exec_write);

    // Take the fill of the copy or of a report one to five slots ahead a cycle early. Their
    // changed bit and fill are settled from their stage 5, so only the report of the same
    // slot is left for stage 5.
    state = derive(next[5].copy.order, next[5].copy.exec);
    next[5].filled = state.filled;
    for (int j = int'(AHEAD_LAST) - 1; j >= 1; j--) begin
      if (next[5].ahead[j] && xf[4+j].changed) next[5].filled = xf[4+j].row.filled;
    end
    if (next[5].switched) next[5].filled = '0;
  end

  // Stages 5 and 6: cumulative fill, its product with the new price and the new notional
  // less that product, so that stage 7 holds only one subtract per candidate
  always_comb begin
    // Each step reads only some fields of the record
    /* verilator lint_off UNUSEDSIGNAL */
    ord_rec_t rec;
    /* verilator lint_on UNUSEDSIGNAL */
    logic same_fill;

    // Multiply both fills and select after the multipliers, because the fill of the same
    // slot's report arrives from the execution lane in this stage
    rec = follow(od[5], 5, order_write, exec_write);
    same_fill = od[5].ahead[0] && !od[5].switched && xf[5].changed;
    rec.filled = same_fill ? xf[5].row.filled : od[5].filled;
    rec.products = same_fill ? partial_products(od[5].magnitude, xf[5].row.filled)
        : partial_products(od[5].magnitude, od[5].filled);
    next[6] = rec;

    rec = follow(od[6], 6, order_write, exec_write);
    rec.unfilled_notional = unfilled_of(od[6].product, od[6].products);

    // Pick the report that sets the reservation a cycle early. A report's changed bit and
    // choice do not move after its stage 5, so stage 7 starts from registers and only the
    // reservation values cross from the execution lane in that stage.
    for (int j = 0; j <= 3; j++) begin
      rec.reserve_from[j] = od[6].ahead[j] && !rec.switched && xf[6+j].changed;
    end
    rec.same_choice = xf[6].choice;
    next[7] = rec;
  end

  // Stage 7: reservation change of the order
  szp_order_reserve u_reserve (
      .od         (od),
      .xf         (xf),
      .order_write(order_write),
      .exec_write (exec_write),
      .to_stage8  (to_stage8)
  );

  assign next[8] = to_stage8;

  // Stage 8: verdict for each outcome of the two slots ahead
  szp_order_verdict #(
      .NUM_HANDLES(NUM_HANDLES)
  ) u_verdict (
      .od         (od),
      .xf         (xf),
      .order_write(order_write),
      .exec_write (exec_write),
      .available  (available),
      .to_stage9  (to_stage9)
  );

  assign next[9] = to_stage9;

  // Stage 9 and L
  always_comb begin
    logic took_write;

    next[10] = follow(od[9], 9, order_write, exec_write);

    // Compare with the report of the slot and sign both prices a cycle before L. The prices
    // of the held copy and of the row written at L are signed side by side, and the accept
    // only selects one.
    next[10].exec_same = xf[9].handle == next[10].handle;
    took_write = order_write.valid && ((od[9].key_new[KEY_LAST-9] && order_write.allocate)
        || (od[9].target && order_write.handle == od[9].handle));
    for (int t = 0; t < 2; t++) begin
      next[10].signed_price[t] = took_write ? offer_price[t]
          : signed_of(od[9].copy.order.negative[t], od[9].copy.order.terms[t].magnitude);
    end
    next[11] = follow(od[10], 10, order_write, exec_write);
    next[11].accepted = od[10].valid && ledger.ord_accept;
    if (od[10].valid && od[10].is_new) begin
      next[11].target = 1'b1;
      next[11].handle = head_handle;
    end
    for (int s = 12; s <= int'(ORDER_LAST); s++) next[s] = od[s-1];
  end

  // Write the order half at L and name the decided order
  szp_order_commit u_commit (
      .od             (od),
      .report         (xf[EXEC_LAST]),
      .accept         (ledger.ord_accept),
      .sweep_busy     (sweep_busy),
      .head_valid     (head_valid),
      .head_handle    (head_handle),
      .head_generation(head_generation),
      .allocate       (allocate),
      .order_offer    (order_offer),
      .offer_price    (offer_price),
      .order_write    (order_write),
      .ctx_handle     (ctx_handle),
      .ctx_generation (ctx_generation),
      .ctx_matched    (ctx_matched)
  );

  assign link.order_write = order_offer;
  assign ctx.handle = ctx_handle;
  assign ctx.generation = ctx_generation;
  assign ctx.matched = ctx_matched;

  // Reservation change at stage 8
  assign ctx.risk_check = od[8].valid && od[8].risk_check;
  assign ctx.sell = od[8].valid && od[8].sell;
  assign ctx.reserve_delta = od[8].valid ? od[8].reserve_delta : '0;
  assign ctx.qty_delta = od[8].valid ? POSITION_W'(od[8].qty_delta) : '0;

  // Verdict at stage 9
  always_comb begin
    for (int c = 0; c < 4; c++) begin
      verdict.reason[c] = od[9].valid ? reason_e'(od[9].reasons[c]) : REASON_NONE;
    end
  end

  // Terminal orders leave the client order ID table at L
  assign hash_update.coid_delete_valid = link.free_valid;
  assign hash_update.coid_delete_session = link.free_session;
  assign hash_update.coid_delete_coid = link.free_coid;
  assign hash_update.coid_delete_handle = link.free_handle;
  assign hash_update.coid_delete_generation = link.free_generation;

  // Readback after L
  always_comb begin
    order_readback_t data;
    // Each step reads only some fields of the record
    /* verilator lint_off UNUSEDSIGNAL */
    order_state_t state;
    /* verilator lint_on UNUSEDSIGNAL */
    order_half_t order;

    order = od[11].copy.order;
    state = derive(order, od[11].copy.exec);
    data = '0;
    data.flags[READBACK_ALLOCATED] = order.valid;
    data.flags[READBACK_LIVE] = state.live;
    data.flags[READBACK_SELL] = order.sell;
    data.flags[READBACK_REPLACE_PENDING] = order.valid && state.live && state.replace_pending;
    data.flags[READBACK_CANCEL_PENDING] = order.valid && state.live && state.cancel_pending;
    data.generation = order.generation;
    data.session = 8'(order.session);
    data.account = order.account;
    data.instrument = order.instrument;
    data.coid = order.coid;
    data.current_terms = order.terms[state.term_select];
    data.pending_terms = order.terms[!state.term_select];
    data.filled = state.filled;
    data.reserved = state.live ? state.reserved : '0;
    data.reserved_qty = state.live ? state.reserved_qty : '0;

    readback.resp_valid = od[11].readback;
    readback.resp_hit = od[11].target;
    readback.resp_data = od[11].target ? data : '0;
  end

  // Advance the lane
  always_ff @(posedge clk) begin
    for (int s = 1; s <= int'(ORDER_LAST); s++) begin
      od[s] <= next[s];
      if (rst) begin
        od[s].valid <= 1'b0;
        od[s].readback <= 1'b0;
        od[s].accepted <= 1'b0;
        od[s].target <= 1'b0;
        od[s].switched <= 1'b0;
      end
    end
  end

  // Publish the lane for the execution lane
  always_comb begin
    for (int s = 1; s <= int'(ORDER_LAST); s++) begin
      link.order_fwd[s].valid = od[s].valid;
      link.order_fwd[s].is_new = od[s].is_new;
      link.order_fwd[s].is_cancel = od[s].is_cancel;
      link.order_fwd[s].is_replace = od[s].is_replace;
      link.order_fwd[s].gate = od[s].gate;
      link.order_fwd[s].session = od[s].session;
      link.order_fwd[s].target = od[s].target;
      link.order_fwd[s].handle = od[s].handle;
      link.order_fwd[s].terms = '{quantity: od[s].quantity, magnitude: od[s].magnitude};
      link.order_fwd[s].reserved_after = od[s].reserved_after;
      link.order_fwd[s].reserved_qty_after = od[s].reserved_qty_after;
      link.order_fwd[s].accepted = od[s].accepted;
    end
  end

endmodule
