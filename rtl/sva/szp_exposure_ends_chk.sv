// Exposure sums at their ends

module szp_exposure_ends_chk
  import szp_pkg::*;
  import szp_exposure_pkg::*;
(
    input logic clk,
    input logic rst,

    // Verdicts at stage 9
    input reason_e [3:0] reason,
    input logic order_present,
    input logic order_unknown_account,
    input logic order_evaluate,

    // Record at L
    input logic [1:0] select,
    input logic ord_active,
    input logic ord_sell,
    input logic same_account,
    input logic same_pair,
    input logic exe_active,
    input logic exe_fill,
    input logic exe_fill_sell,
    input logic [QTY_W-1:0] exe_fill_qty,
    input logic [NOTIONAL_W-1:0] exe_fill_notional,

    // Rows before the record, as both lanes see them at L
    // Shared structs are used only in part
    // verilator lint_off UNUSEDSIGNAL
    input account_exec_t exec_account_before,
    input position_exec_t exec_position_before,
    input account_exec_t order_account_before,
    input position_exec_t order_position_before,

    // Writes at L
    input logic exec_account_write,
    input account_exec_t exec_account_new,
    input logic exec_position_write,
    input logic exec_free,
    input position_exec_t exec_position_new
    // verilator lint_on UNUSEDSIGNAL
);
  localparam int unsigned W = LEDGER_NOTIONAL_W;

  typedef logic signed [W+1:0] change_t;

  reason_e [3:0] reason_q;
  logic evaluated_q;

  logic on;
  notional_t fill;
  qty_t fill_qty;
  notional_t entry_before;
  notional_t entry_after;
  notional_t net_after;
  qty_t position_after;
  reason_e selected;

  // One change to a signed notional sum that sticks at its ends
  function automatic notional_t net_step(input notional_t value, input logic add,
                                         input logic sell, input notional_t amount);
    logic signed [W:0] result;
    if (value == NET_MAX || value == NET_MIN || !add) return value;
    result = $signed({value[W-1], value});
    result = sell ? result - $signed({1'b0, amount}) : result + $signed({1'b0, amount});
    if (result >= $signed({1'b0, NET_MAX})) return NET_MAX;
    if (result <= $signed({1'b1, NET_MIN})) return NET_MIN;
    return result[W-1:0];
  endfunction

  // P has room in its 66 bits, so the sum is exact before the ends are applied
  function automatic qty_t position_step(input qty_t value, input logic add, input logic sell,
                                         input qty_t amount);
    qty_t result;
    if (value == POSITION_MAX || value == POSITION_MIN || !add) return value;
    result = sell ? value - amount : value + amount;
    if ($signed(result) >= $signed(POSITION_MAX)) return POSITION_MAX;
    if ($signed(result) <= $signed(POSITION_MIN)) return POSITION_MIN;
    return result;
  endfunction

  function automatic change_t magnitude(input notional_t value);
    magnitude = value[W-1] ? -change_t'($signed(value)) : change_t'($signed(value));
  endfunction

  function automatic notional_t gross_step(input notional_t value, input change_t change);
    change_t result;
    if (value == GROSS_MAX) return value;
    result = change_t'({2'b00, value}) + change;
    if (result >= change_t'({2'b00, GROSS_MAX})) return GROSS_MAX;
    return result[W-1:0];
  endfunction

  function automatic logic net_at_end(input notional_t value);
    net_at_end = value == NET_MAX || value == NET_MIN;
  endfunction

  function automatic logic position_at_end(input qty_t value);
    position_at_end = value == POSITION_MAX || value == POSITION_MIN;
  endfunction

  // Hold the verdicts until L
  always_ff @(posedge clk) begin
    reason_q <= reason;
    evaluated_q <= order_present && !order_unknown_account && order_evaluate;
  end

  // Rows after the record's report
  always_comb begin
    on = exe_active && exe_fill;
    fill = nwiden(exe_fill_notional);
    fill_qty = qwiden(POSITION_W'(exe_fill_qty));
    entry_before = exec_position_before.net;
    if (exec_position_write) begin
      entry_after = exec_free ? '0 : exec_position_new.net;
    end else begin
      entry_after = entry_before;
    end
    net_after = (same_account && exec_account_write) ? exec_account_new.net
        : order_account_before.net;
    if (same_pair && exec_position_write) begin
      position_after = exec_free ? '0 : exec_position_new.position;
    end else begin
      position_after = order_position_before.position;
    end
    selected = reason_q[select];
  end

  // Every written sum is the one before it changed once, stopping at its ends for good
  assert property (@(posedge clk) disable iff (rst)
      exec_account_write |-> exec_account_new.net
      == net_step(exec_account_before.net, on, exe_fill_sell, fill))
  else $error("szp_exposure_ends_chk: NET %0h after %0h", exec_account_new.net,
              exec_account_before.net);

  assert property (@(posedge clk) disable iff (rst)
      exec_position_write && !exec_free |-> exec_position_new.net
      == net_step(exec_position_before.net, on, exe_fill_sell, fill))
  else $error("szp_exposure_ends_chk: entry net notional %0h after %0h",
              exec_position_new.net, exec_position_before.net);

  assert property (@(posedge clk) disable iff (rst)
      exec_position_write && !exec_free |-> exec_position_new.position
      == position_step(exec_position_before.position, on, exe_fill_sell, fill_qty))
  else $error("szp_exposure_ends_chk: P %0h after %0h", exec_position_new.position,
              exec_position_before.position);

  assert property (@(posedge clk) disable iff (rst)
      exec_account_write |-> exec_account_new.gross
      == gross_step(exec_account_before.gross, magnitude(entry_after) - magnitude(entry_before)))
  else $error("szp_exposure_ends_chk: G %0h after %0h", exec_account_new.gross,
              exec_account_before.gross);

  // An entry whose P is at an end is never freed
  assert property (@(posedge clk) disable iff (rst)
      exec_position_write && exec_free |-> !position_at_end(exec_position_before.position));

  // An order checked against a NET or P at an end fails an exposure limit
  assert property (@(posedge clk) disable iff (rst)
      ord_active && evaluated_q && net_at_end(net_after) |-> selected != REASON_NONE
      && selected <= (ord_sell ? REASON_NET_SHORT_LIMIT : REASON_NET_LONG_LIMIT))
  else $error("szp_exposure_ends_chk: order against NET %0h has reason %0d", net_after, selected);

  assert property (@(posedge clk) disable iff (rst)
      ord_active && evaluated_q && position_at_end(position_after) |-> selected != REASON_NONE)
  else $error("szp_exposure_ends_chk: order against P %0h passed", position_after);
endmodule

bind szp_exposure szp_exposure_ends_chk u_exposure_ends_chk (
    .clk(clk),
    .rst(rst),
    .reason(verdict.reason),
    .order_present(u_order_math.present_q),
    .order_unknown_account(u_order_math.unknown_account_q),
    .order_evaluate(u_order_math.evaluate_q),
    .select(select),
    .ord_active(stage_q[WINDOW].ord_active),
    .ord_sell(stage_q[WINDOW].delta.order_sell),
    .same_account(stage_q[WINDOW].same_account),
    .same_pair(stage_q[WINDOW].same_pair),
    .exe_active(stage_q[WINDOW].exe_active),
    .exe_fill(stage_q[WINDOW].exe_fill),
    .exe_fill_sell(stage_q[WINDOW].exe_fill_sell),
    .exe_fill_qty(stage_q[WINDOW].exe_fill_qty),
    .exe_fill_notional(stage_q[WINDOW].exe_fill_notional),
    .exec_account_before(view_ledger[1].account_exec),
    .exec_position_before(view_ledger[1].position_exec),
    .order_account_before(view_ledger[0].account_exec),
    .order_position_before(view_ledger[0].position_exec),
    .exec_account_write(ledger_event.exec_account),
    .exec_account_new(ledger_event.account_exec),
    .exec_position_write(ledger_event.exec_position),
    .exec_free(ledger_event.exec_free),
    .exec_position_new(ledger_event.position_exec)
);
