// RAM pin register copy

// Each copy stays its own module in synthesis, so that identical copies are not
// merged back into one register that drives every macro pin.
(* keep_hierarchy *)
module szp_ram_copy #(
    parameter int unsigned WIDTH = 1,
    parameter bit          RESET = 1'b0
) (
    input  logic             clk,
    input  logic             rst,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  // Clear only control copies, so that data copies stay plain flops
  always_ff @(posedge clk) begin
    if (RESET && rst) begin
      q <= '0;
    end else begin
      q <= d;
    end
  end

endmodule
