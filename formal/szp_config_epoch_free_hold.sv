// Epoch counters with a free staging hold for the epoch reads proof

// The counters and the boundary are those of the unit. The hold is kept high for the
// SHORT_STAGING_HOLD cycles after a commit and is free in every other cycle, so the hold of the
// unit, high for STAGING_HOLD cycles after a commit, is one of the choices the solver has.
`ifndef FREE_HOLD_SOURCE
`define FREE_HOLD_SOURCE szp_config_epoch_formal.hold_extend
`endif

module szp_config_epoch
  import szp_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic commit,
    input logic load_low,
    input logic load_high,
    input logic [EPOCH_W/2-1:0] load_value,
    output logic [EPOCH_W-1:0] committed,
    output logic [EPOCH_W-1:0] current,
    output logic hold
);
  localparam int unsigned HOLD_CYCLES = COMMIT_DELAY + `SHORT_STAGING_HOLD - 1;
  localparam int unsigned HOLD_W = $clog2(HOLD_CYCLES + 1);

  logic [COMMIT_DELAY-2:0] pending;
  logic boundary;
  logic [HOLD_W-1:0] hold_count;

  // Delay each commit to its boundary, Tc + COMMIT_DELAY
  always_ff @(posedge clk) begin
    if (rst || load_low || load_high) pending <= '0;
    else pending <= {pending[COMMIT_DELAY-3:0], commit};
  end

  assign boundary = pending[COMMIT_DELAY-2];

  szp_config_epoch_counter u_committed (
      .clk(clk),
      .rst(rst),
      .increment(commit),
      .load_low(load_low),
      .load_high(load_high),
      .load_value(load_value),
      .count(committed)
  );

  szp_config_epoch_counter u_current (
      .clk(clk),
      .rst(rst),
      .increment(boundary),
      .load_low(load_low),
      .load_high(load_high),
      .load_value(load_value),
      .count(current)
  );

  // Count the short hold, and extend it by the harness input
  always_ff @(posedge clk) begin
    if (rst) hold_count <= '0;
    else if (commit) hold_count <= HOLD_W'(HOLD_CYCLES);
    else if (hold_count != '0) hold_count <= hold_count - 1'b1;
  end

  assign hold = hold_count != '0 || `FREE_HOLD_SOURCE;
endmodule
