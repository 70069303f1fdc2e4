// Execution lane cover points

module szp_cover_exec
  import szp_pkg::*;
(
    input logic                clk,
    input logic                rst,
    input logic                report_valid,
    input logic                report_fill,
    input logic                report_live,
    input logic                report_cancel_pending,
    input logic [HANDLE_W-1:0] report_handle,
    input logic [   QTY_W-1:0] report_quantity,
    input logic                order_valid,
    input logic                order_replace,
    input logic                order_target,
    input logic [HANDLE_W-1:0] order_handle,
    input logic [   QTY_W-1:0] order_quantity
);

  logic live_fill;

  assign live_fill = report_valid && report_fill && report_live;

  // Both lanes of one slot at L carry the same order
  c_replace_raise_with_fill :
  cover property (@(posedge clk) disable iff (rst)
      live_fill && order_valid && order_replace && order_target && order_handle == report_handle
      && order_quantity > report_quantity);

  c_fill_after_cancel :
  cover property (@(posedge clk) disable iff (rst) live_fill && report_cancel_pending);

endmodule

bind szp_exec szp_cover_exec u_cover_exec (
    .clk                  (clk),
    .rst                  (rst),
    .report_valid         (ex[szp_order_pkg::EXEC_LAST].valid),
    .report_fill          (ex[szp_order_pkg::EXEC_LAST].is_fill),
    .report_live          (ex[szp_order_pkg::EXEC_LAST].live),
    .report_cancel_pending(ex[szp_order_pkg::EXEC_LAST].cancel_pending),
    .report_handle        (ex[szp_order_pkg::EXEC_LAST].handle),
    .report_quantity      (ex[szp_order_pkg::EXEC_LAST].current_terms.quantity),
    .order_valid          (of[szp_order_pkg::EXEC_LAST].valid),
    .order_replace        (of[szp_order_pkg::EXEC_LAST].is_replace),
    .order_target         (of[szp_order_pkg::EXEC_LAST].target),
    .order_handle         (of[szp_order_pkg::EXEC_LAST].handle),
    .order_quantity       (of[szp_order_pkg::EXEC_LAST].terms.quantity)
);
