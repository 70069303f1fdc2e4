// Fill notional stand-in for the exposure proof

// The multiplier is replaced by its inputs placed side by side, with the same four-cycle
// latency. Every 96-bit value can still reach the ledger, and the solver needs no product.
module szp_exposure_fill
  import szp_pkg::*;
(
    input  logic                  clk,
    input  logic [   PRICE_W-1:0] price,
    input  logic [     QTY_W-1:0] quantity,
    output logic [NOTIONAL_W-1:0] notional
);
  localparam int unsigned LATENCY = 4;

  logic [NOTIONAL_W-1:0] delay_q[LATENCY];

  // Delay the placed inputs
  always_ff @(posedge clk) begin
    delay_q[0] <= {price, quantity};
    for (int stage = 1; stage < LATENCY; stage++) begin
      delay_q[stage] <= delay_q[stage-1];
    end
  end

  assign notional = delay_q[LATENCY-1];

endmodule
