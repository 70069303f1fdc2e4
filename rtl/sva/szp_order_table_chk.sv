// Order table checks

module szp_order_table_chk
  import szp_pkg::*;
  import szp_order_pkg::*;
#(
    parameter int unsigned NUM_HANDLES = 65536,
    localparam int unsigned COUNT_W = $clog2(NUM_HANDLES + 1),
    localparam int unsigned INDEX_W = (NUM_HANDLES > 1) ? $clog2(NUM_HANDLES) : 1
) (
    input logic clk,
    input logic rst,
    input logic init_busy,
    input logic slot_ord_valid,
    input logic slot_exe_valid,
    input logic slot_rb_valid,
    input reason_e [3:0] reason,
    input logic depends,
    input logic order_write_valid,
    input logic order_write_allocate,
    input logic [HANDLE_W-1:0] order_write_handle,
    input logic exec_write_valid,
    input logic [HANDLE_W-1:0] exec_write_handle,
    input logic exec_write_closed,
    input logic exec_write_term_select,
    input logic [GEN_W-1:0] exec_write_generation,
    input logic exec_write_reserve_seen,
    input logic report_target,
    input logic report_same,
    input logic report_writes,
    input logic report_term_select,
    input logic [GEN_W-1:0] report_generation,
    input logic report_reserve_toggle,
    input logic free_valid,
    input logic [HANDLE_W-1:0] free_handle,
    input logic allocate,
    input logic head_valid,
    input logic [HANDLE_W-1:0] head_handle,
    input logic [COUNT_W-1:0] queued,
    input logic [COUNT_W-1:0] stored,
    input logic [1:0] buffer_count,
    input logic arriving,
    input logic read,
    input logic read_en,
    input logic [INDEX_W-1:0] read_index,
    input logic late_read_en,
    input logic [HANDLE_W-1:0] late_read_handle,
    input logic risk_check,
    input logic [NOTIONAL_W-1:0] reserve_delta,
    input logic [POSITION_W-1:0] qty_delta
);

  // Skip the first edge, where registers still hold power-up values
  bit armed;
  always_ff @(posedge clk) armed <= 1'b1;

  // Check the sweep
  assert property (@(posedge clk) disable iff (rst || !armed) !init_busy |=> !init_busy)
  else $error("szp_order_table_chk: init_busy rose without a reset");

  assert property (@(posedge clk) disable iff (rst || !armed)
      init_busy |-> !slot_ord_valid && !slot_exe_valid && !slot_rb_valid)
  else $error("szp_order_table_chk: record during the sweep");

  // Check the verdict set. Only capacity differs between the combinations, unless a request
  // or report of the same order is still undecided ahead
  for (genvar c = 0; c < 4; c++) begin : g_reason
    assert property (@(posedge clk) disable iff (rst || !armed)
        reason[c] == REASON_NONE
        || (reason[c] >= REASON_DUPLICATE_COID && reason[c] <= REASON_QTY_BELOW_FILLED)
        || reason[c] == REASON_CAPACITY_ORDERS)
    else $error("szp_order_table_chk: reason %0d is not the order table's", reason[c]);

    assert property (@(posedge clk) disable iff (rst || !armed)
        reason[c] == reason[0] || reason[c] == REASON_CAPACITY_ORDERS
        || reason[0] == REASON_CAPACITY_ORDERS || depends)
    else $error("szp_order_table_chk: combinations differ beyond capacity");
  end

  // The order lane takes the same-slot report's write from its stage-9 registers, so they must
  // match the write at L
  assert property (@(posedge clk) disable iff (rst || !armed)
      report_target && report_same |-> report_writes == exec_write_valid)
  else $error("szp_order_table_chk: same-slot report write differs from its stage-9 form");

  assert property (@(posedge clk) disable iff (rst || !armed)
      report_target && report_same && exec_write_valid |-> exec_write_term_select
      == report_term_select && exec_write_generation == report_generation
      && exec_write_reserve_seen == report_reserve_toggle)
  else $error("szp_order_table_chk: same-slot report row differs from the order lane's copy");

  // Check table writes
  assert property (@(posedge clk) disable iff (rst || !armed)
      order_write_valid |-> 32'(order_write_handle) < NUM_HANDLES)
  else $error("szp_order_table_chk: order half write out of range");

  assert property (@(posedge clk) disable iff (rst || !armed)
      exec_write_valid |-> 32'(exec_write_handle) < NUM_HANDLES)
  else $error("szp_order_table_chk: execution half write out of range");

  // An order ends only through a write of its execution half
  assert property (@(posedge clk) disable iff (rst || !armed)
      free_valid |-> exec_write_valid && exec_write_closed && exec_write_handle == free_handle)
  else $error("szp_order_table_chk: free without a closing write");

  // A handle freed in this cycle is not allocated in the same cycle
  assert property (@(posedge clk) disable iff (rst || !armed)
      free_valid && allocate |-> free_handle != head_handle)
  else $error("szp_order_table_chk: freed handle allocated in the same cycle");

  // Check the free list
  assert property (@(posedge clk) disable iff (rst || !armed)
      order_write_valid && order_write_allocate |-> allocate && head_valid)
  else $error("szp_order_table_chk: allocation without a free handle");

  assert property (@(posedge clk) disable iff (rst || !armed) 32'(queued) <= NUM_HANDLES)
  else $error("szp_order_table_chk: free list holds more than every handle");

  assert property (@(posedge clk) disable iff (rst || !armed)
      queued != '0 |-> buffer_count != '0 || arriving)
  else $error("szp_order_table_chk: queued handle not at the head");

  assert property (@(posedge clk) disable iff (rst || !armed)
      32'(queued) == 32'(stored) + 32'(buffer_count) + 32'(arriving))
  else $error("szp_order_table_chk: free list count inconsistent");

  assert property (@(posedge clk) disable iff (rst || !armed) read |-> stored != '0)
  else $error("szp_order_table_chk: free list read while empty");

  // The read presented at stage 2 must be the one that stage 3 would have formed from the
  // lookup result or the record's own handle
  assert property (@(posedge clk) disable iff (rst || !armed)
      late_read_en |-> $past(read_en) && HANDLE_W'($past(read_index)) == late_read_handle)
  else $error("szp_order_table_chk: read presented ahead differs from the stage-3 read");

  // Check the reservation change
  assert property (@(posedge clk) disable iff (rst || !armed)
      reserve_delta != '0 || qty_delta != '0 |-> risk_check)
  else $error("szp_order_table_chk: reservation change without a risk check");

endmodule

bind szp_order_table szp_order_table_chk #(
    .NUM_HANDLES(NUM_HANDLES)
) u_order_table_chk (
    .clk                 (clk),
    .rst                 (rst),
    .init_busy           (init_busy),
    .slot_ord_valid      (slot.ord_valid),
    .slot_exe_valid      (slot.exe_valid),
    .slot_rb_valid       (slot.rb_valid),
    .reason              (verdict.reason),
    .depends             (od[9].valid && od[9].depends),
    .order_write_valid   (order_write.valid),
    .order_write_allocate(order_write.allocate),
    .order_write_handle  (order_write.handle),
    .exec_write_valid    (exec_write.valid),
    .exec_write_handle   (exec_write.handle),
    .exec_write_closed   (exec_write.row.closed),
    .exec_write_term_select(exec_write.row.term_select),
    .exec_write_generation(exec_write.row.generation),
    .exec_write_reserve_seen(exec_write.row.reserve_seen),
    .report_target       (od[10].valid && od[10].target && !od[10].is_new),
    .report_same         (od[10].exec_same && exec_write.handle == od[10].handle),
    .report_writes       (xf[EXEC_LAST].writes),
    .report_term_select  (xf[EXEC_LAST].write_term_select),
    .report_generation   (od[10].copy.order.generation),
    .report_reserve_toggle(od[10].copy.order.reserve_toggle),
    .free_valid          (link.free_valid),
    .free_handle         (link.free_handle),
    .allocate            (allocate),
    .head_valid          (head_valid),
    .head_handle         (head_handle),
    .queued              (u_free_list.queued),
    .stored              (u_free_list.stored),
    .buffer_count        (u_free_list.buffer_count),
    .arriving            (u_free_list.arriving),
    .read                (u_free_list.read),
    .read_en             (order_rd_en),
    .read_index          (order_rd_index),
    .late_read_en        ((od[3].readback || (od[3].valid && od[3].gate)) ? od[3].target
        : od[3].valid && !od[3].switched && coid_target),
    .late_read_handle    ((od[3].readback || (od[3].valid && od[3].gate)) ? od[3].handle
        : lookup.ord_coid_handle),
    .risk_check          (ctx.risk_check),
    .reserve_delta       (ctx.reserve_delta),
    .qty_delta           (ctx.qty_delta)
);
