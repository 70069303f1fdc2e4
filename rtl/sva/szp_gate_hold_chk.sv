// Order hold checks at the top

module szp_gate_hold_chk #(
    parameter int unsigned NUM_SESSIONS = 4
) (
    input logic                    clk,
    input logic                    rst,
    input logic [NUM_SESSIONS-1:0] kill_waiting,
    input logic [NUM_SESSIONS-1:0] s_ord_tready
);

  // Check that no s_ord beat is taken while the session reads waiting in KILL_STATUS
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session
    assert property (@(posedge clk) disable iff (rst) kill_waiting[s] |-> !s_ord_tready[s])
    else $error("szp_gate_hold_chk: s_ord[%0d] ready while KILL_STATUS bit %0d reads 1", s, 8 + s);
  end

endmodule

bind szp_gate szp_gate_hold_chk #(
    .NUM_SESSIONS(NUM_SESSIONS)
) u_gate_hold_chk (
    .clk         (clk),
    .rst         (rst),
    .kill_waiting(kill_waiting),
    .s_ord_tready(s_ord_tready)
);
