// Order lane reservation change at stage S+8

interface szp_order_ctx_if (
    input logic clk
);
  import szp_pkg::*;

  logic risk_check;
  logic sell;
  logic [NOTIONAL_W-1:0] reserve_delta;
  logic [POSITION_W-1:0] qty_delta;

  // Handle of the decided order, at L
  logic [HANDLE_W-1:0] handle;
  logic [GEN_W-1:0] generation;

  // Live order that the record at L matched, zero when none
  order_rec_t matched;

  modport order_table(
      output risk_check, output sell, output reserve_delta, output qty_delta,
      output handle, output generation, output matched
  );
  modport user(
      input risk_check, input sell, input reserve_delta, input qty_delta,
      input handle, input generation, input matched
  );
endinterface
