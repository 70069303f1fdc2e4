// Fill notional multiplier

module szp_exposure_fill
  import szp_pkg::*;
(
    input  logic                  clk,
    input  logic [   PRICE_W-1:0] price,
    input  logic [     QTY_W-1:0] quantity,
    output logic [NOTIONAL_W-1:0] notional
);
  localparam int unsigned PART_W = 16;
  localparam int unsigned PRICE_PARTS = PRICE_W / PART_W;
  localparam int unsigned QTY_PARTS = QTY_W / PART_W;
  localparam int unsigned HALF_W = NOTIONAL_W / 2;
  localparam int unsigned SUM_GUARD_W = 4;

  logic [PRICE_W-1:0] magnitude_q;
  logic [QTY_W-1:0] quantity_q;
  logic [2*PART_W-1:0] partial_q[PRICE_PARTS][QTY_PARTS];
  logic [HALF_W+SUM_GUARD_W-1:0] low_q;
  logic [HALF_W-1:0] high_q;

  // Take the price magnitude
  always_ff @(posedge clk) begin
    magnitude_q <= price[PRICE_W-1] ? (~price + PRICE_W'(1)) : price;
    quantity_q  <= quantity;
  end

  // Form the 16 by 16 partial products
  always_ff @(posedge clk) begin
    for (int p = 0; p < PRICE_PARTS; p++) begin
      for (int q = 0; q < QTY_PARTS; q++) begin
        partial_q[p][q] <= magnitude_q[p*PART_W+:PART_W] * quantity_q[q*PART_W+:PART_W];
      end
    end
  end

  // Sum the products in two halves
  always_ff @(posedge clk) begin
    logic [NOTIONAL_W-1:0] shifted;
    logic [HALF_W+SUM_GUARD_W-1:0] low;
    logic [HALF_W-1:0] high;
    low  = '0;
    high = '0;
    for (int p = 0; p < PRICE_PARTS; p++) begin
      for (int q = 0; q < QTY_PARTS; q++) begin
        shifted = NOTIONAL_W'(partial_q[p][q]) << ((p + q) * PART_W);
        low = low + (HALF_W + SUM_GUARD_W)'(shifted[HALF_W-1:0]);
        high = high + shifted[NOTIONAL_W-1:HALF_W];
      end
    end
    low_q  <= low;
    high_q <= high;
  end

  // Carry the low half into the high half
  always_ff @(posedge clk) begin
    notional <= {high_q + HALF_W'(low_q[HALF_W+SUM_GUARD_W-1:HALF_W]), low_q[HALF_W-1:0]};
  end

endmodule
