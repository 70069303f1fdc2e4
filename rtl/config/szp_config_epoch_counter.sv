// Epoch counter with a split carry

module szp_config_epoch_counter
  import szp_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic increment,
    input logic load_low,
    input logic load_high,
    input logic [EPOCH_W/2-1:0] load_value,
    output logic [EPOCH_W-1:0] count
);
  localparam int unsigned HALF_W = EPOCH_W / 2;

  logic [HALF_W-1:0] low;
  logic [HALF_W-1:0] high;
  logic low_full;

  // The carry into the high half is known a cycle ahead, so no add spans 64 bits
  always_ff @(posedge clk) begin
    if (rst) begin
      low <= '0;
      high <= '0;
      low_full <= 1'b0;
    end else if (load_low) begin
      low <= load_value;
      low_full <= &load_value;
    end else if (load_high) begin
      high <= load_value;
    end else if (increment) begin
      low <= low + 1'b1;
      low_full <= low == {{(HALF_W - 1) {1'b1}}, 1'b0};
      if (low_full) high <= high + 1'b1;
    end
  end

  assign count = {high, low};
endmodule
