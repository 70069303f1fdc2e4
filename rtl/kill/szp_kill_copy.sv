// Sweep read register copy

// Each copy stays its own module in synthesis, so that identical copies are not merged back
// into one register that drives the read pins of every bank.
(* keep_hierarchy *)
module szp_kill_copy #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk,
    input  logic             rst,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  always_ff @(posedge clk) begin
    if (rst) begin
      q <= '0;
    end else begin
      q <= d;
    end
  end

endmodule
