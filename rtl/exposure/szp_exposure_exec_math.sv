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
    // verilator lint_on UNUSEDSIGNAL

    // Stage 8 operands for the order lane of the same slot
    output noperand_t [1:0] own_net_after,
    output noperand_t [1:0] own_net_before,

    // Stage 9 results for the slot behind
    output logic [3:0] free,
    output noperand_t [1:0] net_after_operand,
    output noperand_t [1:0] net_before_operand,

    // Ledger stage: combination select and the rows to write
    input logic [1:0] select,
    input logic full,
    output logic touch,
    output logic free_selected,
    output account_exec_t account_exec_new,
    output position_exec_t position_exec_new
);
  localparam int unsigned COMBOS = 4;

  // Stage 8 registers
  nsplit_t released_buy_split_q[COMBOS];
  nsplit_t released_sell_split_q[COMBOS];
  nsplit_t net_split_q;
  nsplit_t gross_zero_split_q[2];
  nsplit_t gross_keep_split_q[2];
  qsplit_t position_split_q;
  qsplit_t qty_buy_split_q[COMBOS];
  qsplit_t qty_sell_split_q[COMBOS];
  logic [3:0] free_q;
  noperand_t net_after_operand_q[2];
  noperand_t net_before_operand_q[2];
  notional_t net_after_q[2];
  logic [1:0] one_zeroed_q;
  qty_t own_buy_q[COMBOS];
  qty_t own_sell_q[COMBOS];
  logic touch_q;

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

  // Stage 8: split sums and flat tests
  always_ff @(posedge clk) begin
    logic one_account;
    logic one_pair;
    logic one_order_pair;
    nsplit_t sum;
    nsplit_t gross;
    qty_t term[6];
    logic [5:0] negative;
    logic flat_position;
    logic [3:0] flat_buy;
    logic [3:0] flat_sell;
    logic [COMBOS-1:0] one_alt;
    logic [COMBOS-1:0] own_alt;
    notional_t one_release;
    notional_t own_release;
    qty_t one_qty;
    qty_t own_qty;

    one_account = one_delta.exec_on && one_ahead.exec_account;
    one_pair = one_delta.exec_on && one_ahead.exec_pair;
    one_order_pair = one_delta.order_on && one_ahead.order_pair;

    // Pick each report's release per combination. The slot one ahead was at stage 8 a cycle
    // ago, so its first accept bit is now the second and its second is decided
    for (int c = 0; c < COMBOS; c++) begin
      one_alt[c] = (one_delta.release_alt_on[0] && c[1])
          || (one_delta.release_alt_on[1] && one_accept);
      own_alt[c] = (own.release_alt_on[0] && c[0]) || (own.release_alt_on[1] && c[1]);
    end

    // Account released notional and released quantities
    for (int c = 0; c < COMBOS; c++) begin
      one_release = nrelease(one_delta, one_alt[c]);
      own_release = nrelease(own, own_alt[c]);
      one_qty = qrelease(one_delta, one_alt[c]);
      own_qty = qrelease(own, own_alt[c]);
      sum = nterm(base_account.released_buy);
      sum = nplus(sum, one_account && !one_delta.release_sell, one_release);
      released_buy_split_q[c] <= nplus(sum, own.exec_on && !own.release_sell, own_release);
      sum = nterm(base_account.released_sell);
      sum = nplus(sum, one_account && one_delta.release_sell, one_release);
      released_sell_split_q[c] <= nplus(sum, own.exec_on && own.release_sell, own_release);
      qty_buy_split_q[c] <= qplus(
          qplus(qterm(base_position.released_buy), one_pair && !one_delta.release_sell, one_qty),
          own.exec_on && !own.release_sell,
          own_qty
      );
      qty_sell_split_q[c] <= qplus(
          qplus(qterm(base_position.released_sell), one_pair && one_delta.release_sell, one_qty),
          own.exec_on && own.release_sell,
          own_qty
      );
      own_buy_q[c] <= (own.exec_on && !own.release_sell) ? own_qty : '0;
      own_sell_q[c] <= (own.exec_on && own.release_sell) ? own_qty : '0;
    end

    // Account net
    sum = nterm(base_account.net);
    sum = nsigned(sum, one_account && one_delta.fill_on, one_delta.fill_sell, one_delta.fill);
    net_split_q <= nsigned(sum, own.exec_on && own.fill_on, own.fill_sell, own.fill);

    // Account gross per accept of the slot two ahead
    for (int a = 0; a < 2; a++) begin
      gross = nterm(base_account.gross);
      gross = noperand(gross, one_account && !one_zeroed[a], one_net_after);
      gross = noperand(gross, one_account, one_net_before);
      gross = noperand(gross, own.exec_on, own_net_before[a]);
      gross_zero_split_q[a] <= gross;
      gross_keep_split_q[a] <= noperand(gross, own.exec_on, own_net_after[a]);
    end

    // Position and released quantities
    position_split_q <= qsigned(
        qsigned(
            qterm(
                base_position.position
            ),
            one_pair && one_delta.fill_on && !one_full,
            one_delta.fill_sell,
            one_delta.fill_qty
        ),
        own.exec_on && own.fill_on,
        own.fill_sell,
        own.fill_qty
    );

    // Flat after this report, per combination
    term = '{default: '0};
    negative = '0;
    term[0] = base_position.position;
    term[1] = (one_pair && one_delta.fill_on && !one_full) ? one_delta.fill_qty : '0;
    negative[1] = one_delta.fill_sell;
    term[2] = (own.exec_on && own.fill_on) ? own.fill_qty : '0;
    negative[2] = own.fill_sell;
    flat_position = sum_is_zero(term, negative);
    for (int c = 0; c < 4; c++) begin
      term = '{default: '0};
      negative = 6'b011100;
      term[0] = base_order[c/2].reserved_buy;
      term[1] = (c % 2 == 1 && one_order_pair && !one_delta.order_sell) ? one_delta.reserve_qty : '0;
      term[2] = base_position.released_buy;
      term[3] = (one_pair && !one_delta.release_sell) ? qrelease(one_delta, one_alt[c]) : '0;
      term[4] = (own.exec_on && !own.release_sell) ? qrelease(own, own_alt[c]) : '0;
      flat_buy[c] = sum_is_zero(term, negative);
      term[0] = base_order[c/2].reserved_sell;
      term[1] = (c % 2 == 1 && one_order_pair && one_delta.order_sell) ? one_delta.reserve_qty : '0;
      term[2] = base_position.released_sell;
      term[3] = (one_pair && one_delta.release_sell) ? qrelease(one_delta, one_alt[c]) : '0;
      term[4] = (own.exec_on && own.release_sell) ? qrelease(own, own_alt[c]) : '0;
      flat_sell[c] = sum_is_zero(term, negative);
      free_q[c] <= own.exec_on && flat_position && flat_buy[c] && flat_sell[c];
    end

    for (int a = 0; a < 2; a++) begin
      net_after_operand_q[a]  <= own_net_after[a];
      net_before_operand_q[a] <= own_net_before[a];
    end
    for (int a = 0; a < 2; a++) net_after_q[a] <= net_after[a];
    one_zeroed_q <= one_pair ? one_zeroed : 2'b00;
    touch_q <= own.exec_on && (own.fill_on || own.release_qty != '0
        || own.release_qty_alt != '0);
  end

  // Stage 9: resolve
  always_ff @(posedge clk) begin
    for (int c = 0; c < COMBOS; c++) begin
      released_buy_l[c] <= nresolve(released_buy_split_q[c]);
      released_sell_l[c] <= nresolve(released_sell_split_q[c]);
      qty_buy_l[c] <= qresolve(qty_buy_split_q[c]);
      qty_sell_l[c] <= qresolve(qty_sell_split_q[c]);
      own_buy_l[c] <= own_buy_q[c];
      own_sell_l[c] <= own_sell_q[c];
    end
    net_l <= nresolve(net_split_q);
    for (int a = 0; a < 2; a++) begin
      gross_zero_l[a] <= nresolve(gross_zero_split_q[a]);
      gross_keep_l[a] <= nresolve(gross_keep_split_q[a]);
    end
    position_l <= qresolve(position_split_q);
    free_l <= free_q;
    for (int a = 0; a < 2; a++) net_after_l[a] <= net_after_q[a];
    one_zeroed_l <= one_zeroed_q;
    touch_l <= touch_q;
  end

  assign free = free_q;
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
    after_two = select[1];
    free_selected = free_l[select];
    zeroed = free_selected || full;
    account_exec_new.released_buy = released_buy_l[select];
    account_exec_new.released_sell = released_sell_l[select];
    account_exec_new.net = net_l;
    account_exec_new.gross = zeroed ? gross_zero_l[after_two] : gross_keep_l[after_two];
    if (free_selected) begin
      position_exec_new = '0;
    end else begin
      position_exec_new.released_buy =
          one_zeroed_l[after_two] ? own_buy_l[select] : qty_buy_l[select];
      position_exec_new.released_sell =
          one_zeroed_l[after_two] ? own_sell_l[select] : qty_sell_l[select];
      position_exec_new.position = position_l;
      position_exec_new.net = net_after_l[after_two];
    end
  end

endmodule
