// Kill unit checks

module szp_kill_chk
  import szp_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS = 4,
    parameter int unsigned CREDITS = 4,
    parameter int unsigned CREDIT_W = 3,
    parameter int unsigned RESEND_DEPTH = 8,
    parameter int unsigned RESEND_COUNT_W = 4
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
    input logic [NUM_SESSIONS-1:0]               order_hold,
    input logic [NUM_SESSIONS-1:0]               match_valid,
    input logic [NUM_SESSIONS-1:0]               found,
    input logic [NUM_SESSIONS-1:0]               resend_valid,
    input logic [NUM_SESSIONS-1:0]               resend_pop,
    input logic [NUM_SESSIONS-1:0]               match_pop,
    input logic [NUM_SESSIONS-1:0]               resend_push,
    input logic [NUM_SESSIONS-1:0][RESEND_COUNT_W-1:0] resend_count,
    input logic                                  recancel_valid,
    input logic                                  refuse_valid,
    input logic                                  free_valid,
    input logic [     STAMP_W-1:0]               recancel_launch,
    input logic [     STAMP_W-1:0]               report_launch,
    input logic                                  account_queue_full,
    input logic                                  kill_event,
    input logic                                  account_rise,
    input logic                                  sweep_start,
    input logic                                  sweep_running,
    input logic                                  busy
);

  logic [STAGE_LEDGER+1:1][STAMP_W-1:0] launch_line;
  logic free_before;

  // Follow each report's launch stamp from S to one cycle after L
  always_ff @(posedge clk) begin
    launch_line <= {launch_line[STAGE_LEDGER:1], report_launch};
  end

  assert property (@(posedge clk) disable iff (rst)
      recancel_valid |-> recancel_launch == launch_line[STAGE_LEDGER+1])
  else $error("szp_kill_chk: refused cancel arrived out of step with its report's slot");

  // Check that a refused cancel and the end of an order, both one cycle after L, never meet in
  // the summary's answer half
  always_ff @(posedge clk) begin
    if (rst) free_before <= 1'b0;
    else free_before <= free_valid;
  end

  assert property (@(posedge clk) disable iff (rst) refuse_valid |-> !free_before)
  else $error("szp_kill_chk: refused cancel and order end meet in one cycle");

  // Check the credit loop of every session
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session
    int unsigned passed;

    // Count refused cancels that took a slot ahead of a waiting sweep match
    always_ff @(posedge clk) begin
      if (rst || match_pop[s]) passed <= 0;
      else if (resend_pop[s] && match_valid[s]) passed <= passed + 1;
    end

    assert property (@(posedge clk) disable iff (rst)
        resend_pop[s] && match_valid[s] |-> passed < RESEND_DEPTH)
    else $error("szp_kill_chk: session %0d sent %0d refused cancels in a row ahead of a sweep match",
                s, passed + 1);

    // Check the hold of s_ord against the status bit and every gate cancel still owed
    assert property (@(posedge clk) disable iff (rst) waiting[s] |-> order_hold[s])
    else $error("szp_kill_chk: session %0d reads waiting but its s_ord is not held", s);

    assert property (@(posedge clk) disable iff (rst)
        match_valid[s] || resend_valid[s] || found[s] || in_flight[s] != '0 |-> order_hold[s])
    else $error("szp_kill_chk: session %0d has gate cancels owed but its s_ord is not held", s);

    assert property (@(posedge clk) disable iff (rst)
        resend_push[s] |-> 32'(resend_count[s]) < RESEND_DEPTH)
    else $error("szp_kill_chk: session %0d lost a gate cancel after a refused cancel", s);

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

  assert property (@(posedge clk) disable iff (rst) account_rise |-> !account_queue_full)
  else $error("szp_kill_chk: account kill arrived while 8 wait for their sweeps");

  assert property (@(posedge clk) disable iff (rst) kill_event |-> busy)
  else $error("szp_kill_chk: kill not reported busy");

  assert property (@(posedge clk) disable iff (rst) sweep_running |-> busy)
  else $error("szp_kill_chk: sweep runs while not busy");

endmodule

bind szp_kill szp_kill_chk #(
    .NUM_SESSIONS(NUM_SESSIONS),
    .CREDITS(CREDITS),
    .CREDIT_W(CREDIT_W),
    .RESEND_DEPTH(RESEND_DEPTH),
    .RESEND_COUNT_W(RESEND_COUNT_W)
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
    .order_hold           (order_hold),
    .match_valid          (match_valid),
    .found                (found),
    .resend_valid         (resend_valid),
    .resend_pop           (resend_pop),
    .match_pop            (match_pop),
    .resend_push          (resend_push),
    .resend_count         (resend_count),
    .recancel_valid       (recancel.valid),
    .refuse_valid         (refuse_valid),
    .free_valid           (free_valid),
    .recancel_launch      (recancel.launch),
    .report_launch        (slot.exe_launch),
    .account_queue_full   (account_queue_full),
    .kill_event           (kill_event),
    .account_rise         (account_rise),
    .sweep_start          (sweep_start),
    .sweep_running        (sweep_running),
    .busy                 (busy)
);
