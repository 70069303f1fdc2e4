// FIFO unit testbench

module szp_fifo_tb #(
    parameter int unsigned DEPTH   = 5,
    parameter int unsigned WIDTH   = 8,
    parameter bit          USE_RAM = 1'b0
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned MAX_HIDDEN_CYCLES = 2;
  localparam int unsigned PHASE_CYCLES = 97;

  logic               clk;
  logic               rst;
  logic               push;
  logic [  WIDTH-1:0] push_data;
  logic               full;
  logic               pop;
  logic [  WIDTH-1:0] pop_data;
  logic               empty;
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] almost_full_level;
  logic               almost_full;

  szp_fifo #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .USE_RAM(USE_RAM)
  ) u_dut (
      .clk              (clk),
      .rst              (rst),
      .push             (push),
      .push_data        (push_data),
      .full             (full),
      .pop              (pop),
      .pop_data         (pop_data),
      .empty            (empty),
      .count            (count),
      .almost_full_level(almost_full_level),
      .almost_full      (almost_full)
  );

  // Reference queue and statistics
  logic [WIDTH-1:0] model[$];
  string test_name;
  int unsigned seed;
  int unsigned cycles;
  int unsigned errors;
  int unsigned pushes;
  int unsigned pops;
  int unsigned full_hits;
  int unsigned busy_resets;
  int unsigned first_cycle_pushes;
  int unsigned hidden_cycles;
  int unsigned push_percent;
  int unsigned pop_percent;
  int unsigned reset_left;
  bit after_reset;

  always #5 clk = ~clk;

  task automatic fail(input string message);
    errors++;
    $display("ERROR %0t %s", $time, message);
    if (errors >= 10) begin
      $fatal(1, "ERROR too many mismatches");
    end
  endtask

  // Compare outputs with the reference queue
  task automatic check_outputs();
    if (int'(count) != model.size()) begin
      fail($sformatf("count %0d, expected %0d", count, model.size()));
    end
    if (full != (model.size() == DEPTH)) begin
      fail($sformatf("full %0b with %0d entries", full, model.size()));
    end
    if (almost_full != (model.size() >= int'(almost_full_level))) begin
      fail($sformatf(
           "almost_full %0b with %0d entries, level %0d",
           almost_full,
           model.size(),
           almost_full_level
           ));
    end
    if (!empty && model.size() == 0) begin
      fail("empty deasserted with no entry");
    end
    if (!empty && model.size() != 0 && pop_data != model[0]) begin
      fail($sformatf("head %0h, expected %0h", pop_data, model[0]));
    end

    // The RAM variant may hide its head for a bounded time
    if (empty && model.size() != 0) begin
      hidden_cycles++;
      if (!USE_RAM || hidden_cycles > MAX_HIDDEN_CYCLES) begin
        fail($sformatf("empty asserted with %0d entries for %0d cycles", model.size(), hidden_cycles
             ));
      end
    end else begin
      hidden_cycles = 0;
    end
  endtask

  // Pick stimulus for the next edge
  task automatic drive(input int unsigned cycle);
    if (cycle % PHASE_CYCLES == 0) begin
      push_percent = 10 + 40 * $urandom_range(2);
      pop_percent = 10 + 40 * $urandom_range(2);
      almost_full_level = COUNT_W'($urandom_range(DEPTH));
    end

    push = 1'b0;
    pop = 1'b0;
    push_data = WIDTH'({$urandom(), $urandom()});

    if (reset_left == 0 && $urandom_range(299) == 0) begin
      reset_left = 1 + $urandom_range(2);
      if (model.size() != 0) begin
        busy_resets++;
      end
    end
    if (reset_left != 0) begin
      rst = 1'b1;
      reset_left--;
      after_reset = 1'b1;
      return;
    end
    rst = 1'b0;

    // Push in the first cycle after every reset
    if (after_reset) begin
      push = 1'b1;
      first_cycle_pushes++;
      after_reset = 1'b0;
    end else begin
      push = !full && $urandom_range(99) < push_percent;
    end
    pop = !empty && $urandom_range(99) < pop_percent;
  endtask

  // Apply the edge to the reference queue
  always @(posedge clk) begin
    if (rst) begin
      model.delete();
    end else begin
      if (pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (push) begin
        model.push_back(push_data);
        pushes++;
      end
    end
  end

  // Note a full FIFO
  always @(posedge clk) begin
    if (!rst && full) begin
      full_hits++;
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "szp_fifo_tb";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    void'($urandom(seed));
    $display("%s: DEPTH=%0d WIDTH=%0d USE_RAM=%0b seed=%0d cycles=%0d", test_name, DEPTH, WIDTH,
             USE_RAM, seed, cycles);

    // Reset from random state
    clk = 1'b0;
    rst = 1'b1;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    almost_full_level = COUNT_W'(DEPTH);
    repeat (3) @(posedge clk);

    // Run random traffic
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      check_outputs();
      drive(cycle);
    end
    @(negedge clk);
    check_outputs();

    // Require the interesting cases
    $display("%s: pushes=%0d pops=%0d full=%0d busy_resets=%0d first_cycle_pushes=%0d", test_name,
             pushes, pops, full_hits, busy_resets, first_cycle_pushes);
    if (pushes < cycles / 10 || pops < cycles / 10) fail("too little traffic");
    if (full_hits < 20) fail("the FIFO was rarely full");
    if (busy_resets < 10) fail("too few resets under traffic");
    if (errors != 0) begin
      $fatal(1, "ERROR %0d mismatches", errors);
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  end

  // Stop a hung run
  int unsigned edges;
  always @(posedge clk) begin
    edges++;
    if (edges > cycles + 1000) begin
      $fatal(1, "ERROR cycle watchdog expired after %0d cycles", edges);
    end
  end

endmodule
