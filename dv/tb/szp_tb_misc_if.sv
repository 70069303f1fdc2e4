// Testbench clock, reset and side signals

interface szp_tb_misc_if (
    input logic clk
);
  import szp_pkg::MAX_SESSIONS;
  import szp_pkg::AUDIT_BEAT_W;

  logic rst;
  longint cycle;
  logic [63:0] ptp_base;
  logic [MAX_SESSIONS-1:0] link_up;
  logic irq;
  logic audit_tvalid;
  logic audit_tready;
  logic [AUDIT_BEAT_W-1:0] audit_tdata;
  logic [AUDIT_BEAT_W/8-1:0] audit_tkeep;
  logic audit_tlast;
endinterface
