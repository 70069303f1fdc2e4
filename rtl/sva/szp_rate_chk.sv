// Rate bucket assertions

module szp_rate_chk
  import szp_pkg::*;
  import szp_rate_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic init_busy,
    input logic ord_valid,
    input logic touch,
    input logic session_touch,
    input logic [TICK_W-1:0] session_tick,
    input logic [TICK_W-1:0] session_last_tick,
    input logic account_valid,
    input logic [TICK_W-1:0] account_tick,
    input logic [TICK_W-1:0] account_held_tick,
    input logic writeback_valid,
    input bucket_t writeback_message,
    input bucket_t writeback_order,
    input reason_e [3:0] reason
);

  // Stamps must stay well inside the tick wrap
  localparam logic [TICK_W-1:0] HALF_WRAP = TICK_W'(1) << (TICK_W - 1);

  logic [TICK_W-1:0] session_elapsed;
  logic [TICK_W-1:0] account_elapsed;

  assign session_elapsed = session_tick - session_last_tick;
  assign account_elapsed = account_tick - account_held_tick;

  // No record reaches the unit while its RAM is swept
  assert property (@(posedge clk) disable iff (rst) init_busy |-> !ord_valid);
  assert property (@(posedge clk) disable iff (rst) !init_busy |=> !init_busy);
  assert property (@(posedge clk) disable iff (rst) touch |-> ord_valid);

  // A session's registers are never more than one tick old
  assert property (@(posedge clk) disable iff (rst) session_touch |-> session_elapsed <= 1);

  // The refresh keeps every account row inside half a wrap
  assert property (@(posedge clk) disable iff (rst) account_valid && !init_busy
      |-> account_elapsed < HALF_WRAP);

  // A written level never passes full
  assert property (@(posedge clk) disable iff (rst) writeback_valid
      |-> writeback_message.level <= {writeback_message.setting.burst, 16'd0});
  assert property (@(posedge clk) disable iff (rst) writeback_valid
      |-> writeback_order.level <= {writeback_order.setting.burst, 16'd0});

  // Only rate reasons leave the unit
  for (genvar c = 0; c < 4; c++) begin : g_reason
    assert property (@(posedge clk) disable iff (rst) reason[c] == REASON_NONE
        || reason[c] == REASON_SESSION_MSG_RATE || reason[c] == REASON_ACCOUNT_MSG_RATE
        || reason[c] == REASON_SESSION_ORDER_RATE || reason[c] == REASON_ACCOUNT_ORDER_RATE);
  end
endmodule

bind szp_rate szp_rate_chk u_rate_chk (
    .clk(clk),
    .rst(rst),
    .init_busy(init_busy),
    .ord_valid(slot.ord_valid),
    .touch(entry.touch),
    .session_touch(stage_q[8].touch),
    .session_tick(stage_q[8].tick),
    .session_last_tick(u_session.tick_now),
    .account_valid(u_account.stage_q[2].valid),
    .account_tick(u_account.stage_q[2].tick),
    .account_held_tick(u_account.stage_next[2].held.tick),
    .writeback_valid(u_account.writeback_valid),
    .writeback_message(u_account.writeback_data.message),
    .writeback_order(u_account.writeback_data.order),
    .reason(reasons)
);
