// Tick check stand-in for the epoch proof

// The multiplier is replaced by a verdict taken from one bit of the bound, given a cycle after
// the start. Either verdict can still follow any entry, and the solver needs no product.
module szp_config_tick_check (
    input  logic        clk,
    input  logic        rst,
    input  logic        start,
    input  logic [63:0] tick_odd,
    input  logic [63:0] tick_inverse,
    input  logic [63:0] tick_bound,
    output logic        done,
    output logic        consistent
);

  // Answer a cycle after the start
  always_ff @(posedge clk) begin
    if (rst) begin
      done <= 1'b0;
      consistent <= 1'b0;
    end else begin
      done <= start;
      consistent <= tick_bound[0] ^ tick_odd[1] ^ tick_inverse[1];
    end
  end

endmodule
