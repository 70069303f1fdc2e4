// Notional multiplier, two-cycle latency

module szp_order_notional
  import szp_pkg::*;
  import szp_order_pkg::*;
(
    input logic clk,
    input logic [PRICE_W-1:0] price,
    input logic [QTY_W-1:0] quantity,
    output logic [NOTIONAL_W-1:0] product
);
  logic [7:0][31:0] products;

  // Register partial products, then their sum
  always_ff @(posedge clk) begin
    products <= partial_products(price, quantity);
    product  <= product_sum(products);
  end

endmodule
