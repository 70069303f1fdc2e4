// Gate-level reset and compare test
`timescale 1ps / 1ps

module szp_gate_tb;

  localparam integer PERIOD = 2560;
  localparam integer X_CYCLES = 4;
  localparam integer RESET_CYCLES = 8;
  localparam integer IDLE_CYCLES = 32;
  localparam integer MID_RESET_CYCLES = 4;
  localparam integer MISMATCH_LIMIT = 20;

  reg clk = 1'b0;
  reg rst;
  integer cycle;
  integer unknown;
  integer errors = 0;
  integer mismatches = 0;
  integer compared = 0;
  integer changed = 0;
  integer seed = 1;
  integer random_cycles = 4000;

  // Bind the netlist and the RTL to the same ports
  `include "szp_gate_ports.vh"

  always #(PERIOD / 2) clk = ~clk;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 4000;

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
      compare_outputs(cycle);
    end
    if (errors == 0) $display("gate: reset passed, every control output known through %0d idle cycles", IDLE_CYCLES);

    // Drive random inputs into both and compare every output bit the RTL knows
    $display("gate: comparing the netlist with the RTL over %0d random cycles, seed %0d", random_cycles, seed);
    for (cycle = 0; cycle < random_cycles; cycle = cycle + 1) begin
      @(posedge clk);
      #(PERIOD / 4);
      drive_random();

      // Reset both halfway through, with the inputs still moving
      if (cycle == random_cycles / 2) rst = 1'b1;
      if (cycle == random_cycles / 2 + MID_RESET_CYCLES) rst = 1'b0;

      @(negedge clk);
      compare_outputs(IDLE_CYCLES + cycle);
      if (cycle % 1000 == 999) $display("gate: %0d cycles, %0d mismatches", cycle + 1, mismatches);
    end

    $display("gate: %0d of %0d output bits compared, %0d output changes seen in the RTL, %0d mismatches",
             compared, OUTPUT_BITS * (IDLE_CYCLES + random_cycles), changed, mismatches);
    if (mismatches != 0) begin
      $display("gate: FAIL the netlist differs from the RTL");
      errors = errors + 1;
    end
    if (changed == 0) begin
      $display("gate: FAIL no output of the RTL changed, so the compare shows nothing");
      errors = errors + 1;
    end
    if (errors == 0) $display("gate: PASS reset and %0d compared cycles", random_cycles);
    $finish;
  end

endmodule
