// Egress checks

module szp_egress_chk
  import szp_pkg::*;
#(
    parameter int unsigned RESERVE_LAST = 18
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  own_handoff,
    input logic                  push_ord,
    input logic [   STAMP_W-1:0] lead,
    input logic [RESERVE_LAST:1] reserve,
    input logic                  insert,
    input logic                  cancel_valid,
    input logic                  cancel_ready
);

  // Check hand-off lead time
  assert property (@(posedge clk) disable iff (rst)
      own_handoff |-> lead >= STAMP_W'(DECISION_LATENCY - STAGE_HANDOFF - MAX_SESSIONS) &&
      lead <= STAMP_W'(DECISION_LATENCY - STAGE_HANDOFF - 1))
  else $error("szp_egress_chk: hand-off %0d cycles before its launch", lead);

  // Check every accepted order had its window reserved
  assert property (@(posedge clk) disable iff (rst) push_ord |-> reserve[lead])
  else $error("szp_egress_chk: accepted order launches in an unreserved window");

  // Check the gate cancel handshake
  assert property (@(posedge clk) disable iff (rst) insert |-> cancel_valid && cancel_ready)
  else $error("szp_egress_chk: gate cancel taken without a handshake");

endmodule

bind szp_egress szp_egress_chk #(
    .RESERVE_LAST(RESERVE_LAST)
) u_egress_chk (
    .clk         (clk),
    .rst         (rst),
    .own_handoff (own_handoff),
    .push_ord    (push_ord),
    .lead        (lead),
    .reserve     (reserve),
    .insert      (insert),
    .cancel_valid(cancel_valid),
    .cancel_ready(cancel_ready)
);
