// Exposure unit assertions

module szp_exposure_chk
  import szp_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic init_busy,

    // Slot inputs
    input logic slot_ord_valid,
    input logic slot_exe_valid,
    input logic slot_rb_valid,

    // Stage 8 record and its deltas
    input logic delta_exe_active,
    input logic delta_exe_fill,
    input logic [QTY_W-1:0] delta_fill_qty,
    input logic [NOTIONAL_W-1:0] delta_fill_notional,
    input logic exec_apply,
    input logic exec_fill,
    input logic [QTY_W-1:0] exec_fill_qty,
    input logic [NOTIONAL_W-1:0] exec_fill_notional,
    input logic delta_ord_present,
    input logic order_risk_check,
    input logic [NOTIONAL_W-1:0] order_reserve,
    input logic [POSITION_W-1:0] order_reserve_qty,

    // Verdicts at stage 9
    input reason_e [3:0] reason,

    // Ledger stage
    input logic ledger_ord_present,
    input logic ledger_ord_active,
    input logic ledger_ord_valid,
    input logic ledger_ord_accept,
    input logic ledger_exe_active,
    input logic ledger_full,
    input logic exec_touch,
    input logic exe_write_valid,
    input logic ord_write_valid,
    input logic order_reserves,
    input logic exec_position,
    input logic exec_free,
    input logic order_position,
    input logic [AI_INDEX_W-1:0] exec_index,
    input logic [AI_INDEX_W-1:0] order_index,
    input logic same_pair,
    input logic account_order_write,
    input logic account_exec_write,
    input logic ai_free_valid,

    // Readback
    input logic readback_request,
    input logic readback_response
);
  int unsigned reads_open;

  // The sweep runs once per reset and no traffic arrives during it
  assert property (@(posedge clk) disable iff (rst) !init_busy |=> !init_busy);
  assert property (@(posedge clk) disable iff (rst)
                   init_busy |-> !(slot_ord_valid || slot_exe_valid || slot_rb_valid));
  assert property (@(posedge clk) disable iff (rst)
                   init_busy |-> !(account_order_write || account_exec_write || exec_position
                                   || order_position || ai_free_valid));

  // The report's fill as the execution unit sees it matches the one taken at the slot
  assert property (@(posedge clk) disable iff (rst) !delta_exe_active |-> !exec_apply && !exec_fill);
  assert property (@(posedge clk) disable iff (rst)
                   delta_exe_active |-> exec_fill == delta_exe_fill);
  assert property (@(posedge clk) disable iff (rst)
                   delta_exe_active && delta_exe_fill |-> exec_fill_qty == delta_fill_qty
                   && exec_fill_notional == delta_fill_notional);

  // Only orders in the pipeline carry a reservation
  assert property (@(posedge clk) disable iff (rst) !delta_ord_present |-> !order_risk_check);
  assert property (@(posedge clk) disable iff (rst)
                   !order_risk_check |-> order_reserve == '0 && order_reserve_qty == '0);

  // Only exposure reasons leave the unit
  for (genvar c = 0; c < 4; c++) begin : g_reason
    assert property (@(posedge clk) disable iff (rst)
                     reason[c] == REASON_NONE || reason[c] == REASON_UNKNOWN_ACCOUNT
                     || (reason[c] >= REASON_OPEN_BUY_LIMIT && reason[c] <= REASON_POSITION_SHORT_LIMIT));
  end

  // The decision broadcast matches the record at L
  assert property (@(posedge clk) disable iff (rst || init_busy) ledger_ord_valid == ledger_ord_present);
  assert property (@(posedge clk) disable iff (rst) ledger_ord_accept && ledger_ord_valid |-> ledger_ord_present);

  // A report that changes a position finds its row unless the table is full
  assert property (@(posedge clk) disable iff (rst)
                   ledger_exe_active && exec_touch && !ledger_full |-> exe_write_valid);
  assert property (@(posedge clk) disable iff (rst) ledger_full |-> !exec_position);

  // An accepted order that reserves has a row to write
  assert property (@(posedge clk) disable iff (rst)
                   ledger_ord_accept && ledger_ord_active && order_reserves |-> ord_write_valid);

  // Both lanes write one row only when they hold the same pair
  assert property (@(posedge clk) disable iff (rst)
                   exec_position && order_position && exec_index == order_index |-> same_pair);

  // Frees come only with the report's own row write
  assert property (@(posedge clk) disable iff (rst) ai_free_valid |-> exec_position && exec_free);

  // One response per readback, in order
  always_ff @(posedge clk) begin
    if (rst) begin
      reads_open <= 0;
    end else begin
      reads_open <= reads_open + (readback_request ? 1 : 0) - (readback_response ? 1 : 0);
    end
  end

  assert property (@(posedge clk) disable iff (rst) readback_response |-> reads_open != 0 || readback_request);
  assert property (@(posedge clk) disable iff (rst) reads_open <= 4);
endmodule

bind szp_exposure szp_exposure_chk u_exposure_chk (
    .clk(clk),
    .rst(rst),
    .init_busy(init_busy),
    .slot_ord_valid(slot.ord_valid),
    .slot_exe_valid(slot.exe_valid),
    .slot_rb_valid(slot.rb_valid),
    .delta_exe_active(stage_q[8].exe_active),
    .delta_exe_fill(stage_q[8].exe_fill),
    .delta_fill_qty(stage_q[8].exe_fill_qty),
    .delta_fill_notional(stage_q[8].exe_fill_notional),
    .exec_apply(exec_delta.apply),
    .exec_fill(exec_delta.fill),
    .exec_fill_qty(exec_delta.fill_qty),
    .exec_fill_notional(exec_delta.fill_notional),
    .delta_ord_present(stage_q[8].ord_present),
    .order_risk_check(order_ctx.risk_check),
    .order_reserve(order_ctx.reserve_delta),
    .order_reserve_qty(order_ctx.qty_delta),
    .reason(verdict.reason),
    .ledger_ord_present(stage_q[10].ord_present),
    .ledger_ord_active(stage_q[10].ord_active),
    .ledger_ord_valid(ledger.ord_valid),
    .ledger_ord_accept(ledger.ord_accept),
    .ledger_exe_active(stage_q[10].exe_active),
    .ledger_full(ledger_full),
    .exec_touch(exec_touch),
    .exe_write_valid(lookup.exe_ai_write_valid),
    .ord_write_valid(lookup.ord_ai_write_valid),
    .order_reserves(stage_q[10].delta.order_on && stage_q[10].delta.reserve_qty != '0),
    .exec_position(ledger_event.exec_position),
    .exec_free(ledger_event.exec_free),
    .order_position(ledger_event.order_position),
    .exec_index(ledger_event.exec_index),
    .order_index(ledger_event.order_index),
    .same_pair(stage_q[10].same_pair),
    .account_order_write(ledger_event.order_account),
    .account_exec_write(ledger_event.exec_account),
    .ai_free_valid(hash_update.ai_free_valid),
    .readback_request(stage_q[10].rb_active),
    .readback_response(readback.resp_valid)
);
