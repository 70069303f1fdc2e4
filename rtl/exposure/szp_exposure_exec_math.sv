// Execution lane ledger update

module szp_exposure_exec_math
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
    input slot_delta_t own,
    input notional_t [1:0] net_before,
    input notional_t [1:0] net_after,
    input ends_t [1:0] net_after_ends,
    // verilator lint_on UNUSEDSIGNAL

    // Stage 8 operands for the order lane of the same slot
    output noperand_t [1:0] own_net_after,
    output noperand_t [1:0] own_net_before,

    // Stage 9 results for the slot behind
    output logic [3:0] free,
    output noperand_t [1:0] net_after_operand,
    output noperand_t [1:0] net_before_operand,
    output ends_t one_net_ends,

    // Ledger stage: combination select and the rows to write
    input logic [1:0] select,
    input logic full,
    output logic touch,
    output logic free_selected,
    output account_exec_t account_exec_new,
    output position_exec_t position_exec_new,
    output ends_t position_net_ends
);
  localparam int unsigned COMBOS = 4;

  // Stage 8 registers
  ncsa_t released_buy_sum_q[COMBOS];
  ncsa_t released_sell_sum_q[COMBOS];
  ncsa_t net_sum_q;
  ncsa_t gross_zero_sum_q[2];
  ncsa_t gross_keep_sum_q[2];
  qcsa_t position_sum_q;
  qcsa_t qty_buy_sum_q[COMBOS];
  qcsa_t qty_sell_sum_q[COMBOS];
  logic [3:0] free_q;
  noperand_t net_after_operand_q[2];
  noperand_t net_before_operand_q[2];
  notional_t net_after_q[2];
  logic [1:0] one_zeroed_q;
  qty_t own_buy_q[COMBOS];
  qty_t own_sell_q[COMBOS];
  logic touch_q;
  ends_t net_after_ends_q[2];
  logic one_account_q;
  logic one_pair_q;
  ends_t base_net_ends_q;
  logic [1:0] base_net_top_q;
  logic base_gross_end_q;
  logic base_gross_top_q;
  ends_t base_position_ends_q;

  // Stage 9 registers
  notional_t released_buy_l[COMBOS];
  notional_t released_sell_l[COMBOS];
  notional_t net_l;
  notional_t gross_zero_l[2];
  notional_t gross_keep_l[2];
  qty_t position_l;
  qty_t qty_buy_l[COMBOS];
  qty_t qty_sell_l[COMBOS];
  logic [3:0] free_l;
  notional_t net_after_l[2];
  logic [1:0] one_zeroed_l;
  qty_t own_buy_l[COMBOS];
  qty_t own_sell_l[COMBOS];
  logic touch_l;
  ends_t net_after_ends_l[2];
  ends_t prior_net_ends_l;
  logic [1:0] prior_net_top_l;
  ends_t net_landed_l;
  logic prior_gross_end_l;
  logic prior_gross_top_l;
  logic gross_landed_l[2];
  ends_t prior_position_ends_l;
  ends_t position_landed_l;

  // Ends of the row written at L
  ends_t net_ends_new;
  logic gross_end_new;
  ends_t position_ends_new;

  // Base after the slot two ahead; its net notional comes through the candidates
  account_exec_t base_account;
  // verilator lint_off UNUSEDSIGNAL
  position_exec_t base_position;
  // verilator lint_on UNUSEDSIGNAL
  position_order_t base_order[2];

  always_comb begin
    position_order_t kept;
    base_account = (ledger_event.exec_account && two_ahead.exec_account)
        ? ledger_event.account_exec : view.account_exec;
    base_position = (ledger_event.exec_position && two_ahead.exec_pair)
        ? ledger_event.position_exec : view.position_exec;
    kept = (ledger_event.exec_position && two_ahead.exec_pair && ledger_event.exec_free)
        ? '0 : view.position_order;
    base_order[0] = kept;
    base_order[1] = (ledger_event.order_position_pending && two_ahead.order_pair)
        ? ledger_event.position_order : kept;
  end

  // Net notional operands for the gross
  always_comb begin
    for (int a = 0; a < 2; a++) begin
      own_net_after[a]  = abs_operand(net_after[a]);
      own_net_before[a] = negative_abs_operand(net_before[a]);
    end
  end

  // Stage 8: carry-save sums and flat tests
  always_ff @(posedge clk) begin
    logic one_account;
    logic one_pair;
    logic one_order_pair;
    logic [COMBOS-1:0] one_alt;
    logic [COMBOS-1:0] own_alt;
    logic one_buy;
    logic own_buy;
    noperand_t terms[NOTIONAL_TERMS];
    qoperand_t qty_terms[QTY_TERMS];
    qcsa_t position_sum;
    logic flat_position;
    logic [COMBOS-1:0] flat_buy;
    logic [COMBOS-1:0] flat_sell;

    one_account = one_delta.exec_on && one_ahead.exec_account;
    one_pair = one_delta.exec_on && one_ahead.exec_pair;
    one_order_pair = one_delta.order_on && one_ahead.order_pair;
    one_buy = !one_delta.release_sell;
    own_buy = !own.release_sell;

    // Pick each report's release per combination. The slot one ahead was at stage 8 a cycle
    // ago, so its first accept bit is now the second and its second is decided
    for (int c = 0; c < COMBOS; c++) begin
      one_alt[c] = (one_delta.release_alt_on[0] && c[1])
          || (one_delta.release_alt_on[1] && one_accept);
      own_alt[c] = (own.release_alt_on[0] && c[0]) || (own.release_alt_on[1] && c[1]);
    end

    // Account released notional and released quantities
    for (int c = 0; c < COMBOS; c++) begin
      terms = '{default: '0};
      terms[0] = noperand(1'b1, 1'b0, base_account.released_buy);
      terms[1] = noperand(one_account && one_buy, 1'b0, nrelease(one_delta, one_alt[c]));
      terms[2] = noperand(own.exec_on && own_buy, 1'b0, nrelease(own, own_alt[c]));
      released_buy_sum_q[c] <= nreduce(terms);
      terms[0] = noperand(1'b1, 1'b0, base_account.released_sell);
      terms[1] = noperand(one_account && !one_buy, 1'b0, nrelease(one_delta, one_alt[c]));
      terms[2] = noperand(own.exec_on && !own_buy, 1'b0, nrelease(own, own_alt[c]));
      released_sell_sum_q[c] <= nreduce(terms);

      qty_terms = '{default: '0};
      qty_terms[0] = qoperand(1'b1, 1'b0, base_position.released_buy);
      qty_terms[1] = qoperand(one_pair && one_buy, 1'b0, qrelease(one_delta, one_alt[c]));
      qty_terms[2] = qoperand(own.exec_on && own_buy, 1'b0, qrelease(own, own_alt[c]));
      qty_buy_sum_q[c] <= qreduce(qty_terms);
      qty_terms[0] = qoperand(1'b1, 1'b0, base_position.released_sell);
      qty_terms[1] = qoperand(one_pair && !one_buy, 1'b0, qrelease(one_delta, one_alt[c]));
      qty_terms[2] = qoperand(own.exec_on && !own_buy, 1'b0, qrelease(own, own_alt[c]));
      qty_sell_sum_q[c] <= qreduce(qty_terms);

      own_buy_q[c] <= (own.exec_on && own_buy) ? qrelease(own, own_alt[c]) : '0;
      own_sell_q[c] <= (own.exec_on && !own_buy) ? qrelease(own, own_alt[c]) : '0;
    end

    // Account net
    terms = '{default: '0};
    terms[0] = noperand(1'b1, 1'b0, base_account.net);
    terms[1] = noperand(one_account && one_delta.fill_on, one_delta.fill_sell, one_delta.fill);
    terms[2] = noperand(own.exec_on && own.fill_on, own.fill_sell, own.fill);
    net_sum_q <= nreduce(terms);

    // Account gross per accept of the slot two ahead
    for (int a = 0; a < 2; a++) begin
      terms = '{default: '0};
      terms[0] = noperand(1'b1, 1'b0, base_account.gross);
      terms[1] = gate_operand(one_account && !one_zeroed[a], one_net_after);
      terms[2] = gate_operand(one_account, one_net_before);
      terms[3] = gate_operand(own.exec_on, own_net_before[a]);
      gross_zero_sum_q[a] <= nreduce(terms);
      terms[4] = gate_operand(own.exec_on, own_net_after[a]);
      gross_keep_sum_q[a] <= nreduce(terms);
    end

    // Position, and whether it ends flat
    qty_terms = '{default: '0};
    qty_terms[0] = qoperand(1'b1, 1'b0, base_position.position);
    qty_terms[1] = qoperand(one_pair && one_delta.fill_on && !one_full, one_delta.fill_sell,
                            one_delta.fill_qty);
    qty_terms[2] = qoperand(own.exec_on && own.fill_on, own.fill_sell, own.fill_qty);
    position_sum = qreduce(qty_terms);
    position_sum_q <= position_sum;
    flat_position = qzero(position_sum);

    // Open quantities flat after this report, per combination
    for (int c = 0; c < COMBOS; c++) begin
      qty_terms = '{default: '0};
      qty_terms[0] = qoperand(1'b1, 1'b0, base_order[c/2].reserved_buy);
      qty_terms[1] = qoperand(c % 2 == 1 && one_order_pair && !one_delta.order_sell, 1'b0,
                              one_delta.reserve_qty);
      qty_terms[2] = qoperand(1'b1, 1'b1, base_position.released_buy);
      qty_terms[3] = qoperand(one_pair && one_buy, 1'b1, qrelease(one_delta, one_alt[c]));
      qty_terms[4] = qoperand(own.exec_on && own_buy, 1'b1, qrelease(own, own_alt[c]));
      flat_buy[c] = qzero(qreduce(qty_terms));
      qty_terms[0] = qoperand(1'b1, 1'b0, base_order[c/2].reserved_sell);
      qty_terms[1] = qoperand(c % 2 == 1 && one_order_pair && one_delta.order_sell, 1'b0,
                              one_delta.reserve_qty);
      qty_terms[2] = qoperand(1'b1, 1'b1, base_position.released_sell);
      qty_terms[3] = qoperand(one_pair && !one_buy, 1'b1, qrelease(one_delta, one_alt[c]));
      qty_terms[4] = qoperand(own.exec_on && !own_buy, 1'b1, qrelease(own, own_alt[c]));
      flat_sell[c] = qzero(qreduce(qty_terms));
      free_q[c] <= own.exec_on && flat_position && flat_buy[c] && flat_sell[c];
    end

    for (int a = 0; a < 2; a++) begin
      net_after_operand_q[a]  <= own_net_after[a];
      net_before_operand_q[a] <= own_net_before[a];
    end
    for (int a = 0; a < 2; a++) net_after_q[a] <= net_after[a];
    for (int a = 0; a < 2; a++) net_after_ends_q[a] <= net_after_ends[a];
    one_zeroed_q <= one_pair ? one_zeroed : 2'b00;
    touch_q <= own.exec_on && (own.fill_on || own.release_qty != '0 || own.release_qty_alt != '0);

    // Ends and top bits of the base, for the end tests at L
    one_account_q <= one_account;
    one_pair_q <= one_pair;
    base_net_ends_q <= net_ends(base_account.net);
    base_net_top_q <= base_account.net[LEDGER_NOTIONAL_W-1-:2];
    base_gross_end_q <= base_account.gross == GROSS_MAX;
    base_gross_top_q <= base_account.gross[LEDGER_NOTIONAL_W-1];
    base_position_ends_q <= position_ends(base_position.position);
  end

  // Stage 9: resolve
  always_ff @(posedge clk) begin
    for (int c = 0; c < COMBOS; c++) begin
      released_buy_l[c] <= nsum(released_buy_sum_q[c]);
      released_sell_l[c] <= nsum(released_sell_sum_q[c]);
      qty_buy_l[c] <= qsum(qty_buy_sum_q[c]);
      qty_sell_l[c] <= qsum(qty_sell_sum_q[c]);
      own_buy_l[c] <= own_buy_q[c];
      own_sell_l[c] <= own_sell_q[c];
    end
    net_l <= nsum(net_sum_q);
    for (int a = 0; a < 2; a++) begin
      gross_zero_l[a] <= nsum(gross_zero_sum_q[a]);
      gross_keep_l[a] <= nsum(gross_keep_sum_q[a]);
    end
    position_l <= qsum(position_sum_q);
    free_l <= free_q;
    for (int a = 0; a < 2; a++) net_after_l[a] <= net_after_q[a];
    for (int a = 0; a < 2; a++) net_after_ends_l[a] <= net_after_ends_q[a];
    one_zeroed_l <= one_zeroed_q;
    touch_l <= touch_q;

    // Sums that land exactly on an end, found without the carry chain
    net_landed_l.high <= nmatch(net_sum_q, NET_MAX);
    net_landed_l.low <= nmatch(net_sum_q, NET_MIN);
    for (int a = 0; a < 2; a++) gross_landed_l[a] <= nmatch(gross_keep_sum_q[a], GROSS_MAX);
    position_landed_l.high <= qmatch(position_sum_q, POSITION_MAX);
    position_landed_l.low <= qmatch(position_sum_q, POSITION_MIN);

    // The row as the slot one ahead leaves it at L, or the base when it writes no row of ours
    if (one_account_q && ledger_event.exec_account) begin
      prior_net_ends_l <= net_ends_new;
      prior_net_top_l <= ledger_event.account_exec.net[LEDGER_NOTIONAL_W-1-:2];
      prior_gross_end_l <= gross_end_new;
      prior_gross_top_l <= ledger_event.account_exec.gross[LEDGER_NOTIONAL_W-1];
    end else begin
      prior_net_ends_l <= base_net_ends_q;
      prior_net_top_l <= base_net_top_q;
      prior_gross_end_l <= base_gross_end_q;
      prior_gross_top_l <= base_gross_top_q;
    end
    prior_position_ends_l <= (one_pair_q && ledger_event.exec_position) ? position_ends_new
        : base_position_ends_q;
  end

  assign free = free_q;
  assign one_net_ends = net_after_ends_q[one_accept];
  always_comb begin
    for (int a = 0; a < 2; a++) begin
      net_after_operand[a]  = net_after_operand_q[a];
      net_before_operand[a] = net_before_operand_q[a];
    end
  end
  assign touch = touch_l;

  // Ledger stage: select the combination
  always_comb begin
    logic after_two;
    logic zeroed;
    notional_t gross_keep;
    after_two = select[1];
    free_selected = free_l[select];
    zeroed = free_selected || full;
    gross_keep = gross_keep_l[after_two];

    // Saturate from registered flags. A sum held at an end stays there, and a sum that was
    // exact before this report can only wrap toward the end its top bits are near.
    net_ends_new.high = prior_net_ends_l.high
        || (prior_net_top_l == 2'b01 && (net_l[LEDGER_NOTIONAL_W-1] || net_landed_l.high));
    net_ends_new.low = prior_net_ends_l.low
        || (prior_net_top_l == 2'b10 && (!net_l[LEDGER_NOTIONAL_W-1] || net_landed_l.low));

    // Only a kept entry can raise the gross, by less than a quarter of its range
    gross_end_new = prior_gross_end_l || (!zeroed && prior_gross_top_l
        && (gross_keep[LEDGER_NOTIONAL_W-1-:2] == 2'b00 || gross_landed_l[after_two]));

    position_ends_new.high = !free_selected && (prior_position_ends_l.high
        || (!position_l[LEDGER_QTY_W-1]
            && (position_l[LEDGER_QTY_W-2-:2] != 2'b00 || position_landed_l.high)));
    position_ends_new.low = !free_selected && (prior_position_ends_l.low
        || (position_l[LEDGER_QTY_W-1]
            && (position_l[LEDGER_QTY_W-2-:2] != 2'b11 || position_landed_l.low)));
    position_net_ends = free_selected ? '0 : net_after_ends_l[after_two];

    account_exec_new.released_buy = released_buy_l[select];
    account_exec_new.released_sell = released_sell_l[select];
    account_exec_new.net = net_ends_new.high ? NET_MAX : (net_ends_new.low ? NET_MIN : net_l);
    account_exec_new.gross = gross_end_new ? GROSS_MAX
        : (zeroed ? gross_zero_l[after_two] : gross_keep);
    if (free_selected) begin
      position_exec_new = '0;
    end else begin
      position_exec_new.released_buy =
          one_zeroed_l[after_two] ? own_buy_l[select] : qty_buy_l[select];
      position_exec_new.released_sell =
          one_zeroed_l[after_two] ? own_sell_l[select] : qty_sell_l[select];
      position_exec_new.position = position_ends_new.high ? POSITION_MAX
          : (position_ends_new.low ? POSITION_MIN : position_l);
      position_exec_new.net = net_after_l[after_two];
    end
  end

endmodule
