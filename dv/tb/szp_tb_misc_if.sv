// Testbench clock, reset and side signals

interface szp_tb_misc_if (
    input logic clk
);
  logic rst;
  longint cycle;
  logic [63:0] ptp_base;
  logic [MAX_SESSIONS-1:0] link_up;
  logic irq;
  logic audit_tvalid;
  logic audit_tready;

  import szp_pkg::MAX_SESSIONS;
endinterface
