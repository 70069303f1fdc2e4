// Gate-level reset test
`timescale 1ps / 1ps

module szp_gate_reset_tb;

  localparam integer PERIOD = 2560;
  localparam integer X_CYCLES = 4;
  localparam integer RESET_CYCLES = 8;
  localparam integer IDLE_CYCLES = 32;

  reg clk = 1'b0;
  reg rst;
  integer cycle;
  integer unknown;
  integer errors = 0;

  // Bind the netlist ports
  `include "szp_gate_ports.vh"

  always #(PERIOD / 2) clk = ~clk;

  initial begin
    // Hold reset with every other input unknown
    rst = 1'b1;
    drive_unknown();
    for (cycle = 0; cycle < X_CYCLES; cycle = cycle + 1) @(posedge clk);

    // Hold reset with the inputs idle
    drive_idle();
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) @(posedge clk);
    @(negedge clk);
    count_unknown(unknown);
    if (unknown != 0) begin
      $display("gate: FAIL %0d control outputs unknown at the end of reset", unknown);
      errors = errors + 1;
    end

    // Leave reset and stay idle
    @(posedge clk);
    #(PERIOD / 8) rst = 1'b0;
    for (cycle = 0; cycle < IDLE_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      count_unknown(unknown);
      if (unknown != 0) begin
        $display("gate: FAIL %0d control outputs unknown %0d cycles after reset", unknown, cycle + 1);
        errors = errors + 1;
      end
    end

    if (errors == 0) $display("gate: PASS every control output known from reset through %0d idle cycles", IDLE_CYCLES);
    $finish;
  end

endmodule
