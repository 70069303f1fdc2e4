// RAM pin register copy

// Each copy stays its own module in synthesis, so that identical copies are not
// merged back into one register that drives every macro pin.
(* keep_hierarchy *)
module szp_ram_copy #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  always_ff @(posedge clk) begin
    q <= d;
  end

endmodule
