// Decision hand-off to egress at stage S+11

interface szp_handoff_if (
    input logic clk
);
  import szp_pkg::*;

  logic valid;
  logic [SESSION_W-1:0] session;
  logic accept;
  order_rec_t rec;
  logic [STAMP_W-1:0] launch;

  modport decision(output valid, output session, output accept, output rec, output launch);
  modport egress(input valid, input session, input accept, input rec, input launch);
endinterface
