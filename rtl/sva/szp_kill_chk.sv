// Kill unit checks

module szp_kill_chk
  import szp_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS = 4,
    parameter int unsigned CREDITS = 4,
    parameter int unsigned CREDIT_W = 3
) (
    input logic                                  clk,
    input logic                                  rst,
    input logic [NUM_SESSIONS-1:0]               offer_valid,
    input logic [NUM_SESSIONS-1:0]               take,
    input logic [NUM_SESSIONS-1:0]               started,
    input logic                                  drop_valid,
    input logic [   SESSION_W-1:0]               drop_session,
    input logic [NUM_SESSIONS-1:0][CREDIT_W-1:0] in_flight,
    input logic [NUM_SESSIONS-1:0]               waiting,
    input logic                                  kill_event,
    input logic                                  account_rise,
    input logic                                  pending_account_valid,
    input logic                                  sweep_start,
    input logic                                  sweep_running,
    input logic                                  busy
);

  // Check the credit loop of every session
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session
    assert property (@(posedge clk) disable iff (rst) 32'(in_flight[s]) <= CREDITS)
    else $error("szp_kill_chk: session %0d has %0d gate cancels in flight", s, in_flight[s]);

    assert property (@(posedge clk) disable iff (rst) take[s] |-> offer_valid[s])
    else $error("szp_kill_chk: session %0d took a gate cancel that was not offered", s);

    assert property (@(posedge clk) disable iff (rst)
        started[s] || (drop_valid && drop_session == SESSION_W'(s)) |-> in_flight[s] != '0)
    else $error("szp_kill_chk: session %0d returned a gate cancel it did not send", s);

    assert property (@(posedge clk) disable iff (rst) offer_valid[s] |-> waiting[s])
    else $error("szp_kill_chk: session %0d offers a gate cancel while not waiting", s);
  end

  // Check the sweep control
  assert property (@(posedge clk) disable iff (rst) sweep_start |-> !sweep_running)
  else $error("szp_kill_chk: sweep started while one runs");

  assert property (@(posedge clk) disable iff (rst) account_rise |-> !pending_account_valid)
  else $error("szp_kill_chk: account kill arrived while another one waits for its sweep");

  assert property (@(posedge clk) disable iff (rst) kill_event |-> busy)
  else $error("szp_kill_chk: kill not reported busy");

  assert property (@(posedge clk) disable iff (rst) sweep_running |-> busy)
  else $error("szp_kill_chk: sweep runs while not busy");

endmodule

bind szp_kill szp_kill_chk #(
    .NUM_SESSIONS(NUM_SESSIONS),
    .CREDITS(CREDITS),
    .CREDIT_W(CREDIT_W)
) u_kill_chk (
    .clk                  (clk),
    .rst                  (rst),
    .offer_valid          (gate_cancel.offer_valid),
    .take                 (gate_cancel.take),
    .started              (gate_cancel.started),
    .drop_valid           (gate_cancel.drop_valid),
    .drop_session         (gate_cancel.drop_session),
    .in_flight            (in_flight),
    .waiting              (waiting),
    .kill_event           (kill_event),
    .account_rise         (account_rise),
    .pending_account_valid(pending_account_valid),
    .sweep_start          (sweep_start),
    .sweep_running        (sweep_running),
    .busy                 (busy)
);
