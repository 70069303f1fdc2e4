// Order lane exposure checks and reservation

module szp_exposure_order_math
  import szp_pkg::*;
  import szp_exposure_pkg::*;
(
    input logic clk,

    // Stage 8: view through three slots ahead, the slot at L and the slot one ahead
    // Shared structs are used only in part
    // verilator lint_off UNUSEDSIGNAL
    input view_t view,
    input ledger_event_t ledger_event,
    input capture_t two_ahead,
    input slot_delta_t one_delta,
    input capture_t one_ahead,
    input logic one_accept,
    input logic one_full,
    input logic [1:0] one_zeroed,
    input noperand_t one_net_after,
    input noperand_t one_net_before,

    // Stage 8: execution report of the same slot
    input slot_delta_t exec_delta,
    input logic same_account,
    input logic same_pair,
    input noperand_t [1:0] exec_net_after,
    input noperand_t [1:0] exec_net_before,

    // Stage 8: the order and its limits
    input slot_delta_t own,
    input logic present,
    input logic unknown_account,
    input logic evaluate,
    input limits_t limits,
    input logic [POSITION_W-1:0] max_long,
    input logic [POSITION_W-1:0] max_short,
    // verilator lint_on UNUSEDSIGNAL

    // Stage 9
    input logic exec_full,
    input logic [3:0] exec_free,
    output reason_e [3:0] reason,

    // Ledger stage
    input logic [1:0] select,
    input logic exec_zeroed,
    output account_order_t account_order_new,
    output position_order_t position_order_new
);
  localparam int unsigned COMBOS = 4;
  localparam int unsigned VARIANTS = 2;

  // Stage 8 registers
  wflags_t open_flags_q[COMBOS];
  wflags_t net_flags_q[COMBOS];
  wflags_t gross_flags_q[COMBOS][VARIANTS];
  qflags_t reach_flags_q[COMBOS][VARIANTS];
  qflags_t excess_flags_q[COMBOS][VARIANTS];
  ncsa_t buy_sum_q[COMBOS];
  ncsa_t sell_sum_q[COMBOS];
  qcsa_t qty_buy_sum_q[COMBOS];
  qcsa_t qty_sell_sum_q[COMBOS];
  logic present_q;
  logic unknown_account_q;
  logic evaluate_q;
  logic sell_q;
  qty_t own_buy_q;
  qty_t own_sell_q;
  ends_t net_base_ends_q;
  wflags_t net_cross_flags_q[2];
  ends_t position_base_ends_q;
  qflags_t position_cross_flags_q[2];
  logic gross_base_end_q;

  // Ledger stage registers
  notional_t buy_l[COMBOS];
  notional_t sell_l[COMBOS];
  qty_t qty_buy_l[COMBOS];
  qty_t qty_sell_l[COMBOS];
  qty_t own_buy_l;
  qty_t own_sell_l;

  // Base after the slot two ahead, per accept of that slot
  account_exec_t base_account_exec;
  account_order_t base_account_order[2];
  // verilator lint_off UNUSEDSIGNAL
  position_exec_t base_position_exec;
  // verilator lint_on UNUSEDSIGNAL
  position_order_t base_position_order[2];

  always_comb begin
    position_order_t kept;
    base_account_exec = (ledger_event.exec_account && two_ahead.exec_account)
        ? ledger_event.account_exec : view.account_exec;
    base_account_order[0] = view.account_order;
    base_account_order[1] = (ledger_event.order_account_pending && two_ahead.order_account)
        ? ledger_event.account_order : view.account_order;
    base_position_exec = (ledger_event.exec_position && two_ahead.exec_pair)
        ? ledger_event.position_exec : view.position_exec;
    kept = (ledger_event.exec_position && two_ahead.exec_pair && ledger_event.exec_free)
        ? '0 : view.position_order;
    base_position_order[0] = kept;
    base_position_order[1] = (ledger_event.order_position_pending && two_ahead.order_pair)
        ? ledger_event.position_order : kept;
  end

  // Stage 8: every check as one carry-save sum per combination, reduced to chunk flags
  always_ff @(posedge clk) begin
    logic one_account;
    logic one_pair;
    logic one_order_account;
    logic one_order_pair;
    logic own_account;
    logic own_pair;
    logic after_one;
    logic sell;
    logic one_alt;
    logic own_alt;
    logic [1:0] buy_wrapped;
    logic [1:0] sell_wrapped;
    noperand_t reserve;
    qoperand_t reserve_qty;
    noperand_t open_buy[2];
    noperand_t open_sell[2];
    woperand_t wide_buy[5];
    woperand_t wide_sell[5];
    woperand_t wide_reserve;
    woperand_t net[3];
    woperand_t gross[4];
    qoperand_t open_buy_qty[5];
    qoperand_t open_sell_qty[5];
    qoperand_t held[2];
    qoperand_t own_fill;
    qoperand_t position_limit;
    noperand_t terms[NOTIONAL_TERMS];
    woperand_t wide_terms[NOTIONAL_TERMS];
    qoperand_t qty_terms[QTY_TERMS];
    wcsa_t gross_sum;
    qcsa_t reach;
    qcsa_t reach_filled;
    logic position_low;

    one_account = one_delta.exec_on && one_ahead.exec_account;
    one_pair = one_delta.exec_on && one_ahead.exec_pair;
    one_order_account = one_delta.order_on && one_ahead.order_account;
    one_order_pair = one_delta.order_on && one_ahead.order_pair;
    own_account = exec_delta.exec_on && same_account;
    own_pair = exec_delta.exec_on && same_pair;
    sell = own.order_sell;
    reserve = noperand(own.order_on, 1'b0, own.reserve);
    wide_reserve = wsigned(reserve);
    reserve_qty = qoperand(own.order_on, 1'b0, own.reserve_qty);

    // Whether the open notional's running totals wrapped, per accept of the slot two ahead
    for (int v = 0; v < 2; v++) begin
      buy_wrapped[v] = open_wrapped(base_account_order[v].reserved_buy,
                                    base_account_exec.released_buy);
      sell_wrapped[v] = open_wrapped(base_account_order[v].reserved_sell,
                                     base_account_exec.released_sell);
    end

    // Net after the report of this slot, negated for a sell
    net[0] = wsigned(noperand(1'b1, sell, base_account_exec.net));
    net[1] = wsigned(noperand(one_account && one_delta.fill_on, one_delta.fill_sell ^ sell,
                              one_delta.fill));
    net[2] = wsigned(noperand(own_account && exec_delta.fill_on, exec_delta.fill_sell ^ sell,
                              exec_delta.fill));

    // Position after the report of this slot, negated for a sell, with its fill apart
    held[0] = qoperand(1'b1, sell, base_position_exec.position);
    held[1] = qoperand(one_pair && one_delta.fill_on && !one_full, one_delta.fill_sell ^ sell,
                       one_delta.fill_qty);
    own_fill =
        qoperand(own_pair && exec_delta.fill_on, exec_delta.fill_sell ^ sell, exec_delta.fill_qty);

    position_limit = qoperand(1'b1, 1'b1, qwiden(sell ? max_short : max_long));

    // Gross operands of the report one ahead
    gross[0] = wunsigned(1'b1, 1'b0, base_account_exec.gross);
    gross[2] = wsigned(gate_operand(one_account, one_net_before));

    // Net reaching the end opposite the order's own limit, after the report one ahead and
    // after this slot's report
    net_base_ends_q <= net_ends(base_account_exec.net);
    wide_terms = '{default: '0};
    wide_terms[0] = wsigned(noperand(1'b1, !sell, base_account_exec.net));
    wide_terms[1] = wsigned(noperand(one_account && one_delta.fill_on,
                                     one_delta.fill_sell ^ !sell, one_delta.fill));
    wide_terms[2] = wsigned(noperand(1'b1, 1'b1, sell ? NET_MAX - 1'b1 : NET_MAX));
    net_cross_flags_q[0] <= wflags(wreduce(wide_terms));
    wide_terms[3] = wsigned(noperand(own_account && exec_delta.fill_on,
                                     exec_delta.fill_sell ^ !sell, exec_delta.fill));
    net_cross_flags_q[1] <= wflags(wreduce(wide_terms));

    // Position reaching the end it is nearer to. Quantity sums have room, so no test wraps.
    position_low = base_position_exec.position[LEDGER_QTY_W-1];
    position_base_ends_q <= position_ends(base_position_exec.position);
    qty_terms = '{default: '0};
    qty_terms[0] = qoperand(1'b1, position_low, base_position_exec.position);
    qty_terms[1] = qoperand(one_pair && one_delta.fill_on && !one_full,
                            one_delta.fill_sell ^ position_low, one_delta.fill_qty);
    qty_terms[2] = qoperand(1'b1, 1'b1, position_low ? POSITION_MAX : POSITION_MAX - 1'b1);
    position_cross_flags_q[0] <= qflags(qreduce(qty_terms));
    qty_terms[3] = qoperand(own_pair && exec_delta.fill_on, exec_delta.fill_sell ^ position_low,
                            exec_delta.fill_qty);
    position_cross_flags_q[1] <= qflags(qreduce(qty_terms));

    // G at its end fails by itself, because later frees leave it there
    gross_base_end_q <= base_account_exec.gross == GROSS_MAX;

    for (int c = 0; c < COMBOS; c++) begin
      after_one = (c % 2) == 1;
      one_alt = (one_delta.release_alt_on[0] && c[1]) || (one_delta.release_alt_on[1] && one_accept);
      own_alt = (exec_delta.release_alt_on[0] && c[0]) || (exec_delta.release_alt_on[1] && c[1]);

      // Reserved notional with the reservation of the slot one ahead
      open_buy[0] = noperand(1'b1, 1'b0, base_account_order[c/2].reserved_buy);
      open_buy[1] = noperand(after_one && one_order_account && !one_delta.order_sell, 1'b0,
                             one_delta.reserve);
      open_sell[0] = noperand(1'b1, 1'b0, base_account_order[c/2].reserved_sell);
      open_sell[1] =
          noperand(after_one && one_order_account && one_delta.order_sell, 1'b0, one_delta.reserve);

      // Open notional after the report of this slot, with the replace variants taken
      wide_buy[0] = wunsigned(1'b1, 1'b0, base_account_order[c/2].reserved_buy);
      wide_buy[1] = wsigned(open_buy[1]);
      wide_buy[2] = wreleased(base_account_exec.released_buy, buy_wrapped[c/2]);
      wide_buy[3] = wsigned(noperand(one_account && !one_delta.release_sell, 1'b1,
                                     nrelease(one_delta, one_alt)));
      wide_buy[4] = wsigned(noperand(own_account && !exec_delta.release_sell, 1'b1,
                                     nrelease(exec_delta, own_alt)));
      wide_sell[0] = wunsigned(1'b1, 1'b0, base_account_order[c/2].reserved_sell);
      wide_sell[1] = wsigned(open_sell[1]);
      wide_sell[2] = wreleased(base_account_exec.released_sell, sell_wrapped[c/2]);
      wide_sell[3] = wsigned(noperand(one_account && one_delta.release_sell, 1'b1,
                                      nrelease(one_delta, one_alt)));
      wide_sell[4] = wsigned(noperand(own_account && exec_delta.release_sell, 1'b1,
                                      nrelease(exec_delta, own_alt)));

      // Open check
      wide_terms = '{default: '0};
      for (int i = 0; i < 5; i++) wide_terms[i] = sell ? wide_sell[i] : wide_buy[i];
      wide_terms[5] = wide_reserve;
      wide_terms[6] = wsigned(noperand(1'b1, 1'b1, sell ? limits.open_sell : limits.open_buy));
      open_flags_q[c] <= wflags(wreduce(wide_terms));

      // Net check
      wide_terms[6] = wsigned(noperand(1'b1, 1'b1, sell ? limits.net_short : limits.net_long));
      for (int i = 0; i < 3; i++) wide_terms[7+i] = net[i];
      net_flags_q[c] <= wflags(wreduce(wide_terms));

      // Gross check, with and without the report's own entry
      gross[1] = wsigned(gate_operand(one_account && !one_zeroed[c/2], one_net_after));
      gross[3] = wsigned(gate_operand(own_account, exec_net_before[c/2]));
      wide_terms = '{default: '0};
      for (int i = 0; i < 5; i++) begin
        wide_terms[i]   = wide_buy[i];
        wide_terms[5+i] = wide_sell[i];
      end
      for (int i = 0; i < 4; i++) wide_terms[10+i] = gross[i];
      wide_terms[14] = wide_reserve;
      wide_terms[15] = wsigned(noperand(1'b1, 1'b1, limits.gross));
      gross_sum = wreduce(wide_terms);
      gross_flags_q[c][0] <= wflags(
          waccumulate(gross_sum, wsigned(gate_operand(own_account, exec_net_after[c/2])))
      );
      gross_flags_q[c][1] <= wflags(gross_sum);

      // Open quantities and the risk-reducing reach of the order
      open_buy_qty[0] = qoperand(1'b1, 1'b0, base_position_order[c/2].reserved_buy);
      open_buy_qty[1] = qoperand(after_one && one_order_pair && !one_delta.order_sell, 1'b0,
                                 one_delta.reserve_qty);
      open_buy_qty[2] = qoperand(1'b1, 1'b1, base_position_exec.released_buy);
      open_buy_qty[3] =
          qoperand(one_pair && !one_delta.release_sell, 1'b1, qrelease(one_delta, one_alt));
      open_buy_qty[4] =
          qoperand(own_pair && !exec_delta.release_sell, 1'b1, qrelease(exec_delta, own_alt));
      open_sell_qty[0] = qoperand(1'b1, 1'b0, base_position_order[c/2].reserved_sell);
      open_sell_qty[1] = qoperand(after_one && one_order_pair && one_delta.order_sell, 1'b0,
                                  one_delta.reserve_qty);
      open_sell_qty[2] = qoperand(1'b1, 1'b1, base_position_exec.released_sell);
      open_sell_qty[3] =
          qoperand(one_pair && one_delta.release_sell, 1'b1, qrelease(one_delta, one_alt));
      open_sell_qty[4] =
          qoperand(own_pair && exec_delta.release_sell, 1'b1, qrelease(exec_delta, own_alt));
      qty_terms = '{default: '0};
      for (int i = 0; i < 5; i++) qty_terms[i] = sell ? open_sell_qty[i] : open_buy_qty[i];
      qty_terms[5] = reserve_qty;
      qty_terms[6] = held[0];
      qty_terms[7] = held[1];
      reach = qreduce(qty_terms);
      reach_filled = qaccumulate(reach, own_fill);
      reach_flags_q[c][0]  <= qflags(reach_filled);
      reach_flags_q[c][1]  <= qflags(reach);
      excess_flags_q[c][0] <= qflags(qaccumulate(reach_filled, position_limit));
      excess_flags_q[c][1] <= qflags(qaccumulate(reach, position_limit));

      // New reservations if this order is accepted
      terms = '{default: '0};
      terms[0] = open_buy[0];
      terms[1] = open_buy[1];
      terms[2] = noperand(!sell && own.order_on, 1'b0, own.reserve);
      buy_sum_q[c] <= nreduce(terms);
      terms[0] = open_sell[0];
      terms[1] = open_sell[1];
      terms[2] = noperand(sell && own.order_on, 1'b0, own.reserve);
      sell_sum_q[c] <= nreduce(terms);

      // New open quantities if this order is accepted
      qty_terms = '{default: '0};
      qty_terms[0] =
          qoperand(!(one_pair && one_zeroed[c/2]), 1'b0, base_position_order[c/2].reserved_buy);
      qty_terms[1] = open_buy_qty[1];
      qty_terms[2] = qoperand(!sell && own.order_on, 1'b0, own.reserve_qty);
      qty_buy_sum_q[c] <= qreduce(qty_terms);
      qty_terms[0] =
          qoperand(!(one_pair && one_zeroed[c/2]), 1'b0, base_position_order[c/2].reserved_sell);
      qty_terms[1] = open_sell_qty[1];
      qty_terms[2] = qoperand(sell && own.order_on, 1'b0, own.reserve_qty);
      qty_sell_sum_q[c] <= qreduce(qty_terms);
    end

    present_q <= present;
    unknown_account_q <= unknown_account;
    evaluate_q <= evaluate;
    sell_q <= sell;
    own_buy_q <= sell ? '0 : own_qty(own);
    own_sell_q <= sell ? own_qty(own) : '0;
  end

  // Quantity this order reserves, zero when it reserves nothing
  // verilator lint_off UNUSEDSIGNAL
  function automatic qty_t own_qty(input slot_delta_t delta);
    own_qty = delta.order_on ? delta.reserve_qty : '0;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Stage 9: signs from the chunk flags, then the failing check of lowest code
  always_comb begin
    logic gross_zeroed;
    logic reducing;
    logic open_fail;
    logic net_fail;
    logic gross_fail;
    logic position_fail;
    logic variant;
    logic net_end;
    logic [1:0] position_end;

    // Net at an end before, or reaching the end that the compare alone would pass
    net_end = net_base_ends_q.high || net_base_ends_q.low || wpositive(net_cross_flags_q[0])
        || wpositive(net_cross_flags_q[1]);

    // Position at an end, without and with this slot's fill
    position_end[1] = position_base_ends_q.high || position_base_ends_q.low
        || qpositive(position_cross_flags_q[0]);
    position_end[0] = position_end[1] || qpositive(position_cross_flags_q[1]);

    for (int c = 0; c < COMBOS; c++) begin
      gross_zeroed = exec_free[c] || exec_full;
      variant = exec_full;
      reducing = !qpositive(reach_flags_q[c][variant]) && !position_end[variant];
      open_fail = wpositive(open_flags_q[c]);
      net_fail = net_end || wpositive(net_flags_q[c]);
      gross_fail = gross_base_end_q || wpositive(gross_flags_q[c][gross_zeroed]);
      position_fail = qpositive(excess_flags_q[c][variant]) || position_end[variant];
      if (!present_q) begin
        reason[c] = REASON_NONE;
      end else if (unknown_account_q) begin
        reason[c] = REASON_UNKNOWN_ACCOUNT;
      end else if (!evaluate_q) begin
        reason[c] = REASON_NONE;
      end else if (!reducing && open_fail) begin
        reason[c] = sell_q ? REASON_OPEN_SELL_LIMIT : REASON_OPEN_BUY_LIMIT;
      end else if (net_fail) begin
        reason[c] = sell_q ? REASON_NET_SHORT_LIMIT : REASON_NET_LONG_LIMIT;
      end else if (!reducing && gross_fail) begin
        reason[c] = REASON_GROSS_LIMIT;
      end else if (!reducing && position_fail) begin
        reason[c] = sell_q ? REASON_POSITION_SHORT_LIMIT : REASON_POSITION_LONG_LIMIT;
      end else begin
        reason[c] = REASON_NONE;
      end
    end
  end

  // Stage 9: resolve the new reservations
  always_ff @(posedge clk) begin
    for (int c = 0; c < COMBOS; c++) begin
      buy_l[c] <= nsum(buy_sum_q[c]);
      sell_l[c] <= nsum(sell_sum_q[c]);
      qty_buy_l[c] <= qsum(qty_buy_sum_q[c]);
      qty_sell_l[c] <= qsum(qty_sell_sum_q[c]);
    end
    own_buy_l  <= own_buy_q;
    own_sell_l <= own_sell_q;
  end

  // Ledger stage: pick the combination
  always_comb begin
    account_order_new.reserved_buy   = buy_l[select];
    account_order_new.reserved_sell  = sell_l[select];
    position_order_new.reserved_buy  = exec_zeroed ? own_buy_l : qty_buy_l[select];
    position_order_new.reserved_sell = exec_zeroed ? own_sell_l : qty_sell_l[select];
  end

endmodule
