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
  nsplit_t open_split_q[COMBOS];
  nsplit_t net_split_q[COMBOS];
  nsplit_t gross_split_q[COMBOS][VARIANTS];
  qsplit_t reach_split_q[COMBOS][VARIANTS];
  qsplit_t excess_split_q[COMBOS][VARIANTS];
  nsplit_t buy_split_q[COMBOS];
  nsplit_t sell_split_q[COMBOS];
  qsplit_t qty_buy_split_q[COMBOS];
  qsplit_t qty_sell_split_q[COMBOS];
  logic present_q;
  logic unknown_account_q;
  logic evaluate_q;
  logic sell_q;
  qty_t own_buy_q;
  qty_t own_sell_q;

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

  // Stage 8: split sums per combination
  always_ff @(posedge clk) begin
    logic one_account;
    logic one_pair;
    logic one_order_account;
    logic one_order_pair;
    logic own_account;
    logic own_pair;
    logic after_one;
    logic sell;
    nsplit_t released_buy;
    nsplit_t released_sell;
    nsplit_t net;
    nsplit_t open_buy;
    nsplit_t open_sell;
    nsplit_t gross_base;
    nsplit_t reserve;
    qsplit_t position;
    qsplit_t open_buy_qty;
    qsplit_t open_sell_qty;
    qsplit_t reach;
    qsplit_t reserve_qty;
    logic one_alt;
    logic own_alt;

    one_account = one_delta.exec_on && one_ahead.exec_account;
    one_pair = one_delta.exec_on && one_ahead.exec_pair;
    one_order_account = one_delta.order_on && one_ahead.order_account;
    one_order_pair = one_delta.order_on && one_ahead.order_pair;
    own_account = exec_delta.exec_on && same_account;
    own_pair = exec_delta.exec_on && same_pair;
    sell = own.order_sell;
    reserve = nplus(NZERO, own.order_on, own.reserve);
    reserve_qty = qplus(QZERO, own.order_on, own.reserve_qty);

    // Net after the report of this slot
    net = nterm(base_account_exec.net);
    net = nsigned(net, one_account && one_delta.fill_on, one_delta.fill_sell, one_delta.fill);
    net = nsigned(net, own_account && exec_delta.fill_on, exec_delta.fill_sell, exec_delta.fill);

    // Position after the report of this slot, with and without its fill
    position = qterm(base_position_exec.position);
    position = qsigned(position, one_pair && one_delta.fill_on && !one_full, one_delta.fill_sell,
                       one_delta.fill_qty);

    for (int c = 0; c < COMBOS; c++) begin
      after_one = (c % 2) == 1;

      // Released notional after the report of this slot, with the replace variants taken
      one_alt = (one_delta.release_alt_on[0] && c[1]) || (one_delta.release_alt_on[1] && one_accept);
      own_alt = (exec_delta.release_alt_on[0] && c[0]) || (exec_delta.release_alt_on[1] && c[1]);
      released_buy = nterm(base_account_exec.released_buy);
      released_buy = nplus(released_buy, one_account && !one_delta.release_sell,
                           nrelease(one_delta, one_alt));
      released_buy = nplus(released_buy, own_account && !exec_delta.release_sell,
                           nrelease(exec_delta, own_alt));
      released_sell = nterm(base_account_exec.released_sell);
      released_sell = nplus(released_sell, one_account && one_delta.release_sell,
                            nrelease(one_delta, one_alt));
      released_sell = nplus(released_sell, own_account && exec_delta.release_sell,
                            nrelease(exec_delta, own_alt));

      // Open notional
      open_buy = nterm(base_account_order[c/2].reserved_buy);
      open_buy = nplus(open_buy, after_one && one_order_account && !one_delta.order_sell,
                       one_delta.reserve);
      open_buy = nsub(open_buy, released_buy);
      open_sell = nterm(base_account_order[c/2].reserved_sell);
      open_sell = nplus(open_sell, after_one && one_order_account && one_delta.order_sell,
                        one_delta.reserve);
      open_sell = nsub(open_sell, released_sell);

      // New reservations if this order is accepted
      buy_split_q[c] <= nadd(
          nterm(
              base_account_order[c/2].reserved_buy
          ),
          nplus(
              nplus(
                  NZERO, after_one && one_order_account && !one_delta.order_sell, one_delta.reserve
              ),
              !sell,
              reserve_term(
                  own))
      );
      sell_split_q[c] <= nadd(
          nterm(
              base_account_order[c/2].reserved_sell
          ),
          nplus(
              nplus(
                  NZERO, after_one && one_order_account && one_delta.order_sell, one_delta.reserve
              ),
              sell,
              reserve_term(
                  own))
      );

      // Open, net and gross checks
      open_split_q[c] <= nsub(
          nadd(
              sell ? open_sell : open_buy, reserve
          ),
          nterm(
              sell ? limits.open_sell : limits.open_buy)
      );
      net_split_q[c] <= sell ? nsub(
          nsub(nadd(open_sell, reserve), net), nterm(limits.net_short)
      ) : nsub(
          nadd(nadd(net, open_buy), reserve), nterm(limits.net_long)
      );
      gross_base = nterm(base_account_exec.gross);
      gross_base = noperand(gross_base, one_account && !one_zeroed[c/2], one_net_after);
      gross_base = noperand(gross_base, one_account, one_net_before);
      gross_base = noperand(gross_base, own_account, exec_net_before[c/2]);
      gross_base =
          nsub(nadd(nadd(nadd(gross_base, open_buy), open_sell), reserve), nterm(limits.gross));
      gross_split_q[c][0] <= noperand(gross_base, own_account, exec_net_after[c/2]);
      gross_split_q[c][1] <= gross_base;

      // Open quantities and the risk-reducing reach of the order
      open_buy_qty = qterm(base_position_order[c/2].reserved_buy);
      open_buy_qty = qplus(open_buy_qty, after_one && one_order_pair && !one_delta.order_sell,
                           one_delta.reserve_qty);
      open_buy_qty = qminus(open_buy_qty, 1'b1, base_position_exec.released_buy);
      open_buy_qty = qminus(open_buy_qty, one_pair && !one_delta.release_sell,
                            qrelease(one_delta, one_alt));
      open_buy_qty = qminus(open_buy_qty, own_pair && !exec_delta.release_sell,
                            qrelease(exec_delta, own_alt));
      open_sell_qty = qterm(base_position_order[c/2].reserved_sell);
      open_sell_qty = qplus(open_sell_qty, after_one && one_order_pair && one_delta.order_sell,
                            one_delta.reserve_qty);
      open_sell_qty = qminus(open_sell_qty, 1'b1, base_position_exec.released_sell);
      open_sell_qty = qminus(open_sell_qty, one_pair && one_delta.release_sell,
                             qrelease(one_delta, one_alt));
      open_sell_qty = qminus(open_sell_qty, own_pair && exec_delta.release_sell,
                             qrelease(exec_delta, own_alt));
      for (int v = 0; v < VARIANTS; v++) begin
        qsplit_t held;
        held = qsigned(
          position,
          own_pair && exec_delta.fill_on && v == 0,
          exec_delta.fill_sell,
          exec_delta.fill_qty
        );
        reach = sell ? qsub(qadd(open_sell_qty, reserve_qty), held) :
            qadd(qadd(held, open_buy_qty), reserve_qty);
        reach_split_q[c][v]  <= reach;
        excess_split_q[c][v] <= qsub(reach, qterm(qwiden(sell ? max_short : max_long)));
      end

      // New open quantities if this order is accepted
      qty_buy_split_q[c] <= qplus(
          qplus(
              qplus(
                  QZERO, !(one_pair && one_zeroed[c/2]), base_position_order[c/2].reserved_buy
              ),
              after_one && one_order_pair && !one_delta.order_sell,
              one_delta.reserve_qty
          ),
          !sell,
          own_qty(
              own)
      );
      qty_sell_split_q[c] <= qplus(
          qplus(
              qplus(
                  QZERO, !(one_pair && one_zeroed[c/2]), base_position_order[c/2].reserved_sell
              ),
              after_one && one_order_pair && one_delta.order_sell,
              one_delta.reserve_qty
          ),
          sell,
          own_qty(
              own)
      );
    end

    present_q <= present;
    unknown_account_q <= unknown_account;
    evaluate_q <= evaluate;
    sell_q <= sell;
    own_buy_q <= sell ? '0 : own_qty(own);
    own_sell_q <= sell ? own_qty(own) : '0;
  end

  // Reservation of this order, zero when it reserves nothing
  // verilator lint_off UNUSEDSIGNAL
  function automatic notional_t reserve_term(input slot_delta_t delta);
    reserve_term = delta.order_on ? delta.reserve : '0;
  endfunction

  function automatic qty_t own_qty(input slot_delta_t delta);
    own_qty = delta.order_on ? delta.reserve_qty : '0;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Stage 9: resolve and rank the failing checks
  always_comb begin
    logic gross_zeroed;
    logic reducing;
    logic open_fail;
    logic net_fail;
    logic gross_fail;
    logic position_fail;
    logic variant;
    for (int c = 0; c < COMBOS; c++) begin
      gross_zeroed = exec_free[c] || exec_full;
      variant = exec_full;
      reducing = !qpositive(qresolve(reach_split_q[c][variant]));
      open_fail = npositive(nresolve(open_split_q[c]));
      net_fail = npositive(nresolve(net_split_q[c]));
      gross_fail = npositive(nresolve(gross_split_q[c][gross_zeroed]));
      position_fail = qpositive(qresolve(excess_split_q[c][variant]));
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
      buy_l[c] <= nresolve(buy_split_q[c]);
      sell_l[c] <= nresolve(sell_split_q[c]);
      qty_buy_l[c] <= qresolve(qty_buy_split_q[c]);
      qty_sell_l[c] <= qresolve(qty_sell_split_q[c]);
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
