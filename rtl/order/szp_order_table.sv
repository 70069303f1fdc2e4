// Order state table and order lane

module szp_order_table
  import szp_pkg::*;
  import szp_order_pkg::*;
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
  localparam int unsigned KEY_LAST = 10;
  localparam int unsigned AHEAD_LAST = 6;

  typedef struct {
    // Record
    logic valid;
    logic readback;
    logic is_new;
    logic is_cancel;
    logic is_replace;
    logic gate;
    logic [SESSION_W-1:0] session;
    logic [COID_W-1:0] coid;
    logic [ACCOUNT_FIELD_W-1:0] account;
    logic [INSTRUMENT_ID_W-1:0] instrument;
    logic sell;
    logic side_ok;
    logic [QTY_W-1:0] quantity;
    logic [PRICE_W-1:0] magnitude;
    logic negative;
    logic [KEY_LAST:1] key_new;
    logic [NOTIONAL_W-1:0] product;

    // Target order and its copy
    logic switched;
    logic target;
    logic [HANDLE_W-1:0] handle;
    logic [GEN_W-1:0] lookup_generation;
    logic captured_order;
    logic captured_exec;
    order_half_t capture_order;
    exec_half_t capture_exec;
    order_copy_t copy;
    logic [AHEAD_LAST:0] ahead;

    // Reservation change
    logic [QTY_W-1:0] filled;
    logic [7:0][31:0] products;
    logic risk_check;
    logic [NOTIONAL_W-1:0] reserve_delta;
    logic [QTY_W-1:0] qty_delta;
    logic [NOTIONAL_W-1:0] reserved_after;
    logic [QTY_W-1:0] reserved_qty_after;

    // Decision
    logic [3:0] matched;
    logic depends;
    logic [3:0][REASON_W-1:0] reasons;
    logic accepted;
  } ord_rec_t;

  // Each step reads only some fields of the records
  /* verilator lint_off UNUSEDSIGNAL */
  ord_rec_t od[1:ORDER_LAST];
  exec_fwd_t xf[1:EXEC_LAST];
  /* verilator lint_on UNUSEDSIGNAL */
  ord_rec_t next[1:ORDER_LAST];
  ord_rec_t entry;
  order_write_t order_write;
  exec_write_t exec_write;

  logic [NOTIONAL_W-1:0] new_product;
  logic [COUNT_W-1:0] available;
  logic head_valid;
  logic [HANDLE_W-1:0] head_handle;
  logic [GEN_W-1:0] head_generation;
  logic allocate;

  logic sweep_busy;
  logic [INDEX_W-1:0] sweep_index;
  logic order_rd_en;
  logic [INDEX_W-1:0] order_rd_index;
  order_half_t order_rd_order;
  exec_half_t order_rd_exec;
  logic order_wr_en;
  logic [INDEX_W-1:0] order_wr_index;
  order_half_t order_wr_row;
  logic exec_wr_en;
  logic [INDEX_W-1:0] exec_wr_index;
  exec_half_t exec_wr_row;

  assign xf = link.exec_fwd;
  assign exec_write = link.exec_write;

  // Handles below NUM_HANDLES need only the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [INDEX_W-1:0] index_of(input logic [HANDLE_W-1:0] handle);
    return handle[INDEX_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Follow the target through this cycle's writes; an order created in flight with the
  // same key replaces the target
  function automatic ord_rec_t follow(input ord_rec_t rec, input int stage, input order_write_t ow,
                                      input exec_write_t xw);
    ord_rec_t result;
    result = rec;
    if (stage <= int'(KEY_LAST) - 1 && rec.key_new[KEY_LAST-stage] && ow.valid && ow.allocate) begin
      result.switched = 1'b1;
      result.target = 1'b1;
      result.handle = ow.handle;
      result.copy.order = ow.row;
      result.copy.exec = '0;
    end else if (rec.target) begin
      result.copy = snoop(rec.copy, rec.handle, ow, xw);
    end
    return result;
  endfunction

  // Order half and execution half
  szp_ram_2r1w #(
      .DEPTH(NUM_HANDLES),
      .WIDTH($bits(order_half_t))
  ) u_order_half (
      .clk      (clk),
      .rd_en_a  (order_rd_en),
      .rd_addr_a(order_rd_index),
      .rd_data_a(order_rd_order),
      .rd_en_b  (link.rd_en),
      .rd_addr_b(index_of(link.rd_handle)),
      .rd_data_b(link.rd_order),
      .wr_en    (order_wr_en),
      .wr_addr  (order_wr_index),
      .wr_data  (order_wr_row)
  );

  szp_ram_2r1w #(
      .DEPTH(NUM_HANDLES),
      .WIDTH($bits(exec_half_t))
  ) u_exec_half (
      .clk      (clk),
      .rd_en_a  (order_rd_en),
      .rd_addr_a(order_rd_index),
      .rd_data_a(order_rd_exec),
      .rd_en_b  (link.rd_en),
      .rd_addr_b(index_of(link.rd_handle)),
      .rd_data_b(link.rd_exec),
      .wr_en    (exec_wr_en),
      .wr_addr  (exec_wr_index),
      .wr_data  (exec_wr_row)
  );

  // Clear every row after reset
  always_ff @(posedge clk) begin
    if (rst) begin
      sweep_busy  <= 1'b1;
      sweep_index <= '0;
    end else if (sweep_busy) begin
      sweep_index <= sweep_index + 1'b1;
      if (32'(sweep_index) == NUM_HANDLES - 1) sweep_busy <= 1'b0;
    end
  end

  assign init_busy = sweep_busy;

  assign order_wr_en = sweep_busy || order_write.valid;
  assign order_wr_index = sweep_busy ? sweep_index : index_of(order_write.handle);
  assign order_wr_row = sweep_busy ? '0 : order_write.row;
  assign exec_wr_en = sweep_busy || exec_write.valid;
  assign exec_wr_index = sweep_busy ? sweep_index : index_of(exec_write.handle);
  assign exec_wr_row = sweep_busy ? '0 : exec_write.row;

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
    entry = '{default: '0};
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

  // Read the target at stage 3
  always_comb begin
    order_rd_en = 1'b0;
    order_rd_index = index_of(od[3].handle);
    if (od[3].readback || (od[3].valid && od[3].gate)) begin
      order_rd_en = od[3].target;
    end else if (od[3].valid && !od[3].switched && lookup.ord_coid_hit
                 && 32'(lookup.ord_coid_handle) < NUM_HANDLES) begin
      order_rd_en = 1'b1;
      order_rd_index = index_of(lookup.ord_coid_handle);
    end
  end

  // Stages 0 to 4: find the target and form its copy
  always_comb begin
    // Each step reads only some fields of the record
    /* verilator lint_off UNUSEDSIGNAL */
    ord_rec_t rec;
    /* verilator lint_on UNUSEDSIGNAL */
    next[1] = follow(entry, 0, order_write, exec_write);
    next[2] = follow(od[1], 1, order_write, exec_write);
    next[3] = follow(od[2], 2, order_write, exec_write);

    // Take the lookup result and catch the write that the read misses
    rec = od[3];
    rec.product = new_product;
    if (od[3].valid && !od[3].switched && !od[3].gate) begin
      rec.target = order_rd_en;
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
  end

  // Stages 5 and 6: cumulative fill and its product with the new price
  always_comb begin
    // Each step reads only some fields of the record
    /* verilator lint_off UNUSEDSIGNAL */
    ord_rec_t rec;
    /* verilator lint_on UNUSEDSIGNAL */
    // Each step reads only some fields of the record
    /* verilator lint_off UNUSEDSIGNAL */
    order_state_t state;
    /* verilator lint_on UNUSEDSIGNAL */

    rec = follow(od[5], 5, order_write, exec_write);
    state = derive(od[5].copy.order, od[5].copy.exec);
    rec.filled = state.filled;
    for (int j = int'(AHEAD_LAST) - 1; j >= 0; j--) begin
      if (od[5].ahead[j] && !od[5].switched && xf[5+j].changed) rec.filled = xf[5+j].row.filled;
    end
    if (od[5].switched) rec.filled = '0;
    next[6] = rec;

    rec = follow(od[6], 6, order_write, exec_write);
    rec.products = partial_products(od[6].magnitude, od[6].filled);
    next[7] = rec;
  end

  // Stage 7: reservation change of the order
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
    logic [NOTIONAL_W-1:0] filled_notional;
    logic [NOTIONAL_W-1:0] previous;
    logic [QTY_W-1:0] previous_qty;
    logic [NOTIONAL_W:0] change_previous;
    logic [NOTIONAL_W:0] change_current;
    logic [NOTIONAL_W:0] change_pending;
    logic [NOTIONAL_W:0] change_fresh;
    logic [NOTIONAL_W:0] change;
    logic [NOTIONAL_W-1:0] new_notional;
    logic [NOTIONAL_W-1:0] prior;
    logic [QTY_W-1:0] prior_qty;
    logic [QTY_W-1:0] new_leaves;

    rec = follow(od[7], 7, order_write, exec_write);

    // Reservation before the slot: a report one to three slots ahead, else the copy
    state = derive(od[7].copy.order, od[7].copy.exec);
    previous = state.reserved;
    previous_qty = state.reserved_qty;
    for (int j = 3; j >= 1; j--) begin
      if (od[7].ahead[j] && !od[7].switched && xf[7+j].changed) begin
        previous = xf[7+j].row.reserved;
        previous_qty = xf[7+j].row.reserved_qty;
      end
    end

    // Candidate changes for each outcome of the report in the same slot
    filled_notional = product_sum(od[7].products);
    change_previous = {1'b0, od[7].product} - {1'b0, filled_notional} - {1'b0, previous};
    change_current = {1'b0, od[7].product} - {1'b0, filled_notional}
        - {1'b0, xf[7].product_current};
    change_pending = {1'b0, od[7].product} - {1'b0, filled_notional}
        - {1'b0, xf[7].product_pending};
    change_fresh = {1'b0, od[7].product} - {1'b0, previous};

    same = xf[7];
    same_slot = od[7].ahead[0] && !od[7].switched && same.changed;
    new_notional = od[7].switched ? od[7].product : od[7].product - filled_notional;
    change = change_previous;
    prior = previous;
    prior_qty = previous_qty;
    if (od[7].switched) begin
      change = change_fresh;
    end else if (same_slot) begin
      prior = notional_after(same.choice, same.reserved_before, same.product_current,
                             same.product_pending);
      prior_qty = quantity_after(same.choice, same.reserved_qty_before, same.leaves_current,
                                 same.leaves_pending);
      case (same.choice)
        AFTER_CURRENT: change = change_current;
        AFTER_LARGER: begin
          change = (same.product_current >= same.product_pending) ? change_current : change_pending;
        end
        default: change = change_previous;
      endcase
    end

    // Quantities use the cumulative fill of stage 5
    new_leaves = leaves_of(od[7].quantity, od[7].switched ? '0 : od[7].filled, '0);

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
      if (!change[NOTIONAL_W] && change[NOTIONAL_W-1:0] != '0) begin
        rec.reserve_delta  = change[NOTIONAL_W-1:0];
        rec.reserved_after = new_notional;
      end
      if (new_leaves > prior_qty) begin
        rec.qty_delta = new_leaves - prior_qty;
        rec.reserved_qty_after = new_leaves;
      end
      rec.risk_check = rec.reserve_delta != '0 || rec.qty_delta != '0;
    end
    next[8] = rec;
  end

  // Stage 8: verdict for each outcome of the two slots ahead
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

    rec = follow(od[8], 8, order_write, exec_write);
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
    rec.depends = cancel_ahead != '0;
    for (int c = 0; c < 4; c++) begin
      // A report ahead whose own replace or cancel is undecided closes the order only
      // when that request is rejected
      exec = od[8].copy.exec;
      for (int j = 2; j >= 0; j--) begin
        if (od[8].ahead[j] && !od[8].switched && xf[8+j].changed) begin
          exec = xf[8+j].row;
          if (xf[8+j].near_open && ((j + int'(xf[8+j].near_distance) == 1 && c[0])
              || (j + int'(xf[8+j].near_distance) == 2 && c[1]))) begin
            exec.closed = xf[8+j].alt_closed;
            rec.depends = 1'b1;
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
    next[9] = rec;
  end

  // Stage 9 and L
  always_comb begin
    next[10] = follow(od[9], 9, order_write, exec_write);
    next[11] = follow(od[10], 10, order_write, exec_write);
    next[11].accepted = od[10].valid && ledger.ord_accept;
    if (od[10].valid && od[10].is_new) begin
      next[11].target = 1'b1;
      next[11].handle = head_handle;
    end
    for (int s = 12; s <= int'(ORDER_LAST); s++) next[s] = od[s-1];
  end

  // Write the order half at L
  always_comb begin
    // Each step reads only some fields of the record
    /* verilator lint_off UNUSEDSIGNAL */
    ord_rec_t rec;
    /* verilator lint_on UNUSEDSIGNAL */
    order_half_t row;
    exec_half_t exec;
    // Each step reads only some fields of the record
    /* verilator lint_off UNUSEDSIGNAL */
    order_state_t state;
    /* verilator lint_on UNUSEDSIGNAL */
    logic request;

    rec = od[10];
    row = rec.copy.order;
    exec = (exec_write.valid && exec_write.handle == rec.handle) ? exec_write.row : rec.copy.exec;
    state = derive(rec.copy.order, exec);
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
      row.terms[!state.term_select] = '{quantity: rec.quantity, magnitude: rec.magnitude};
      row.negative[!state.term_select] = rec.negative;
      row.replace_request = !row.replace_request;
      if (state.current) row.reserve_toggle = !exec.reserve_seen;
      row.reserved = rec.reserved_after;
      row.reserved_qty = rec.reserved_qty_after;
    end

    allocate = rec.valid && rec.is_new && ledger.ord_accept && head_valid;
    order_write.valid = !sweep_busy && ledger.ord_accept && ((rec.valid && rec.is_new) || request);
    order_write.allocate = rec.is_new;
    order_write.handle = rec.is_new ? head_handle : rec.handle;
    order_write.row = row;
  end

  assign link.order_write = order_write;

  // Decided order at L and the live order it matched
  always_comb begin
    order_half_t order;
    exec_half_t exec;
    // Each step reads only some fields of the record
    /* verilator lint_off UNUSEDSIGNAL */
    order_state_t state;
    /* verilator lint_on UNUSEDSIGNAL */
    logic matched;
    terms_t terms;
    logic negative;

    order = od[10].copy.order;
    exec = (exec_write.valid && exec_write.handle == od[10].handle) ? exec_write.row
        : od[10].copy.exec;
    state = derive(order, exec);
    matched = od[10].matched[{od[12].accepted, od[11].accepted}];
    terms = order.terms[state.term_select];
    negative = order.negative[state.term_select];

    ctx.handle = '0;
    ctx.generation = '0;
    if (od[10].valid && od[10].is_new) begin
      ctx.handle = head_handle;
      ctx.generation = head_generation;
    end else if (od[10].valid && matched) begin
      ctx.handle = od[10].handle;
      ctx.generation = order.generation;
    end

    ctx.matched = '0;
    if (od[10].valid && matched) begin
      ctx.matched.session = SESSION_FIELD_W'(order.session);
      ctx.matched.side = order.sell ? SIDE_SELL : SIDE_BUY;
      ctx.matched.coid = order.coid;
      ctx.matched.price = negative ? ~terms.magnitude + 1'b1 : terms.magnitude;
      ctx.matched.quantity = terms.quantity;
      ctx.matched.account = order.account;
      ctx.matched.instrument = order.instrument;
      ctx.matched.handle = od[10].handle;
      ctx.matched.generation = order.generation;
    end
  end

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
