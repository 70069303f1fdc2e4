// Slot issue checks

module szp_issue_chk
  import szp_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS = 4
) (
    input logic                    clk,
    input logic                    rst,
    input logic [NUM_SESSIONS-1:0] ord_in_valid,
    input logic [NUM_SESSIONS-1:0] ord_wait_valid,
    input logic [NUM_SESSIONS-1:0] exe_in_valid,
    input logic [NUM_SESSIONS-1:0] exe_wait_valid,
    input logic                    slot_ord_valid,
    input logic                    slot_exe_valid,
    input logic                    slot_rb_valid,
    input logic                    slot_valid,
    input logic [   SESSION_W-1:0] slot_session,
    input logic                    req_valid,
    input logic                    req_ready,
    input logic [             1:0] req_table,
    input logic                    ahead_rb_valid,
    input logic                    command_waiting,
    input logic                    last_beat_hold
);

  localparam logic [1:0] TABLE_POSITIONS = 2'd1;

  // Check that no record needs a slot that is still taken
  for (genvar session = 0; session < NUM_SESSIONS; session++) begin : g_session
    assert property (@(posedge clk) disable iff (rst)
        !(ord_in_valid[session] && ord_wait_valid[session]))
    else $error("szp_issue_chk: order slot of session %0d needed twice", session);

    assert property (@(posedge clk) disable iff (rst)
        !(exe_in_valid[session] && exe_wait_valid[session]))
    else $error("szp_issue_chk: execution slot of session %0d needed twice", session);
  end

  // Check slot sessions and lanes
  assert property (@(posedge clk) disable iff (rst) 32'(slot_session) < NUM_SESSIONS)
  else $error("szp_issue_chk: slot session %0d out of range", slot_session);

  assert property (@(posedge clk) disable iff (rst)
      slot_valid == (slot_ord_valid || slot_exe_valid || slot_rb_valid))
  else $error("szp_issue_chk: slot valid does not match its lanes");

  // Check readback placement
  assert property (@(posedge clk) disable iff (rst)
      req_ready |-> req_valid && !slot_ord_valid && slot_rb_valid)
  else $error("szp_issue_chk: readback placed in an order slot");

  assert property (@(posedge clk) disable iff (rst) req_valid && !slot_ord_valid
      && (req_table != TABLE_POSITIONS || !$past(rst) && $past(ahead_rb_valid)) |-> req_ready)
  else $error("szp_issue_chk: readback skipped a free slot");

  // A positions readback reads on the port presented a cycle ahead, so it needs a slot that the
  // preview showed free
  assert property (@(posedge clk) disable iff (rst) req_ready && req_table == TABLE_POSITIONS
      |-> !$past(rst) && $past(ahead_rb_valid))
  else $error("szp_issue_chk: positions readback in a slot that the preview gave an order");

  // Count the cycles that each command has waited, the current one included
  localparam int unsigned HOLD_WAIT = 32;

  logic readback_waiting;
  int unsigned readback_waited;
  int unsigned command_waited;

  assign readback_waiting = req_valid && !req_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      readback_waited <= 0;
      command_waited  <= 0;
    end else begin
      readback_waited <= readback_waiting ? readback_waited + 1 : 0;
      command_waited  <= command_waiting ? command_waited + 1 : 0;
    end
  end

  // Check that the hold follows a wait of 32 cycles and nothing else
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> last_beat_hold == $past(
      readback_waiting && readback_waited + 1 >= HOLD_WAIT
      || command_waiting && command_waited + 1 >= HOLD_WAIT))
  else $error("szp_issue_chk: last-beat hold %b after waits of %0d and %0d cycles",
              last_beat_hold, $past(readback_waited), $past(command_waited));

  // Check that a held command takes its slot or port while the sessions come round once
  assert property (@(posedge clk) disable iff (rst)
      readback_waiting && readback_waited + 1 == HOLD_WAIT |=> ##[0:NUM_SESSIONS] req_ready)
  else $error("szp_issue_chk: held readback took no slot within %0d cycles", NUM_SESSIONS + 1);

  assert property (@(posedge clk) disable iff (rst)
      command_waiting && command_waited + 1 == HOLD_WAIT |=> ##[0:NUM_SESSIONS + 1]
      !command_waiting)
  else $error("szp_issue_chk: held instrument command took no port within %0d cycles",
              NUM_SESSIONS + 1);

endmodule

bind szp_issue szp_issue_chk #(
    .NUM_SESSIONS(NUM_SESSIONS)
) u_issue_chk (
    .clk           (clk),
    .rst           (rst),
    .ord_in_valid  (ord_in_valid),
    .ord_wait_valid(ord_wait_valid),
    .exe_in_valid  (exe_in_valid),
    .exe_wait_valid(exe_wait_valid),
    .slot_ord_valid(slot.ord_valid),
    .slot_exe_valid(slot.exe_valid),
    .slot_rb_valid (slot.rb_valid),
    .slot_valid    (slot.slot_valid),
    .slot_session  (slot.session),
    .req_valid     (readback.req_valid),
    .req_ready     (readback.req_ready),
    .req_table     (readback.req_table),
    .ahead_rb_valid(slot.ahead_rb_valid),
    .command_waiting(slot.command_waiting),
    .last_beat_hold(last_beat_hold)
);
