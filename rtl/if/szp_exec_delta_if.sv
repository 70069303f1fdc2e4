// Execution lane ledger change at stage S+8

interface szp_exec_delta_if (
    input logic clk
);
  import szp_pkg::*;

  logic apply;
  logic sell;
  logic [NOTIONAL_W-1:0] release_notional;
  logic [POSITION_W-1:0] release_qty;
  logic fill;
  logic [QTY_W-1:0] fill_qty;
  logic [NOTIONAL_W-1:0] fill_notional;
  logic [ANOMALY_W-1:0] anomaly;

  modport exec(
      output apply, output sell, output release_notional, output release_qty,
      output fill, output fill_qty, output fill_notional, output anomaly
  );
  modport user(
      input apply, input sell, input release_notional, input release_qty,
      input fill, input fill_qty, input fill_notional, input anomaly
  );
endinterface
