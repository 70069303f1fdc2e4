// Execution lane ledger change at stage S+8

interface szp_exec_delta_if (
    input logic clk
);
  import szp_pkg::*;

  logic apply;
  logic sell;
  logic [NOTIONAL_W-1:0] release_notional;
  logic [POSITION_W-1:0] release_qty;

  // Release if the replace one (bit 0) or two (bit 1) slots ahead is accepted
  logic [1:0] release_alt_on;
  logic [NOTIONAL_W-1:0] release_notional_alt;
  logic [POSITION_W-1:0] release_qty_alt;

  logic fill;
  logic [QTY_W-1:0] fill_qty;
  logic [NOTIONAL_W-1:0] fill_notional;
  logic [ANOMALY_W-1:0] anomaly;

  modport exec(
      output apply, output sell, output release_notional, output release_qty,
      output release_alt_on, output release_notional_alt, output release_qty_alt,
      output fill, output fill_qty, output fill_notional, output anomaly
  );
  modport user(
      input apply, input sell, input release_notional, input release_qty,
      input release_alt_on, input release_notional_alt, input release_qty_alt,
      input fill, input fill_qty, input fill_notional, input anomaly
  );
endinterface
