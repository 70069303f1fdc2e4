// RAM wrapper testbench

module szp_ram_tb;

  // Shapes, with the macro that the selection rule gives in the macro view. Shapes 11
  // to 16 are the largest tables of each wrapper in the small and the large build, and
  // shape 17 is wide enough for one bank per write address copy. The macro view
  // narrows the two large-build tables of 1r1w and 2r1w to one column and keeps their
  // depth, because thousands of tile models take Verilator too long. Shapes 18 to 23
  // present their reads a cycle ahead. The last three sit at the row limit of the
  // rule: a summary bank half of 128 rows, a one-bit account table and a 1r1w of 127
  // rows that stays flops.
  localparam int unsigned SHAPES = 27;
  localparam int unsigned KIND[SHAPES] = '{
      0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 0, 0, 1, 1, 2, 2, 1, 0, 0, 1, 1, 2, 2, 2, 1, 1
  };
  localparam bit AHEAD[SHAPES] = '{
      0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 0, 0, 0
  };
  localparam int unsigned DEPTH[SHAPES] = '{
      4096,
      200,
      100,
      256,
      128,
      300,
      64,
      32,
      64,
      1000,
      16,
      4096,
      32768,
      4096,
      32768,
      8192,
      65536,
      64,
      32768,
      100,
      4096,
      64,
      1000,
      65536,
      128,
      4096,
      127
  };
`ifdef SZP_SYNTH_MACROS
  localparam int unsigned WIDTH[SHAPES] = '{
      45,
      300,
      200,
      500,
      32,
      70,
      100,
      200,
      32,
      50,
      200,
      576,
      576,
      129,
      64,
      449,
      64,
      1100,
      576,
      200,
      129,
      32,
      50,
      64,
      32,
      1,
      32
  };
`else
  localparam int unsigned WIDTH[SHAPES] = '{
      45,
      300,
      200,
      500,
      32,
      70,
      100,
      200,
      32,
      50,
      200,
      576,
      576,
      129,
      129,
      449,
      449,
      1100,
      576,
      200,
      129,
      32,
      50,
      449,
      32,
      1,
      32
  };
`endif
  localparam int unsigned MACRO_DEPTH[SHAPES] = '{
      2048,
      256,
      128,
      256,
      128,
      128,
      64,
      32,
      0,
      128,
      0,
      2048,
      2048,
      128,
      128,
      128,
      128,
      64,
      2048,
      128,
      128,
      0,
      128,
      128,
      128,
      128,
      0
  };
  localparam int unsigned MACRO_WIDTH[SHAPES] = '{
      39,
      32,
      64,
      256,
      64,
      64,
      64,
      46,
      0,
      64,
      0,
      39,
      39,
      64,
      64,
      64,
      64,
      64,
      39,
      64,
      64,
      0,
      64,
      64,
      64,
      64,
      0
  };

  logic clk = 1'b0;
  bit done[SHAPES];
  int unsigned errors[SHAPES];
  string test_name;

  always #5 clk = ~clk;

  for (genvar index = 0; index < SHAPES; index++) begin : g_shape
    szp_ram_bench #(
        .KIND       (KIND[index]),
        .DEPTH      (DEPTH[index]),
        .WIDTH      (WIDTH[index]),
        .MACRO_DEPTH(MACRO_DEPTH[index]),
        .MACRO_WIDTH(MACRO_WIDTH[index]),
        .SEED_OFFSET(index * 7919),
        .AHEAD      (AHEAD[index])
    ) u_bench (
        .clk   (clk),
        .done  (done[index]),
        .errors(errors[index])
    );
  end

  initial begin
    int unsigned total;
    if (!$value$plusargs("test=%s", test_name)) test_name = "szp_ram_tb";
`ifdef SZP_SYNTH_MACROS
    $display("%s: macro view", test_name);
`else
    $display("%s: behavioural view", test_name);
`endif

    // Wait for every bench
    for (int index = 0; index < SHAPES; index++) begin
      wait (done[index]);
      total += errors[index];
    end
    if (total != 0) begin
      $fatal(1, "ERROR %0d mismatches", total);
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  end

  // Stop a hung run
  int unsigned edges;
  always @(posedge clk) begin
    edges++;
    if (edges > 200000) begin
      $fatal(1, "ERROR cycle watchdog expired");
    end
  end

endmodule
