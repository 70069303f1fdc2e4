// Slot issue unit testbench

module tb_szp_issue;

  localparam int BENCHES = 3;
  localparam int WATCHDOG_CYCLES = 200_000;

  logic  clk;
  logic  rst;
  string test_name;
  int    percent_record;
  int    percent_readback;
  int    percent_cancel;
  int    percent_ahead;
  int    percent_command;
  int    percent_reset;
  int    records_wanted;
  int    errors           [BENCHES];
  int    records          [BENCHES];
  int    shared_slots     [BENCHES];
  int    waited           [BENCHES];
  int    readbacks        [BENCHES];
  int    cancels          [BENCHES];
  int    first_cycle      [BENCHES];
  int    readback_holds   [BENCHES];
  int    command_holds    [BENCHES];
  int    readbacks_first  [BENCHES];
  int    longest_readback [BENCHES];
  int    longest_command  [BENCHES];
  bit    done             [BENCHES];
  int    failures;
  int    resets;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_szp_issue_bench #(
      .NUM_SESSIONS(1)
  ) u_one (
      .clk             (clk),
      .rst             (rst),
      .percent_record  (percent_record),
      .percent_readback(percent_readback),
      .percent_cancel  (percent_cancel),
      .percent_ahead   (percent_ahead),
      .percent_command (percent_command),
      .records_wanted  (records_wanted),
      .errors          (errors[0]),
      .records         (records[0]),
      .shared_slots    (shared_slots[0]),
      .waited          (waited[0]),
      .readbacks       (readbacks[0]),
      .cancels         (cancels[0]),
      .first_cycle     (first_cycle[0]),
      .readback_holds  (readback_holds[0]),
      .command_holds   (command_holds[0]),
      .readbacks_first (readbacks_first[0]),
      .longest_readback(longest_readback[0]),
      .longest_command (longest_command[0]),
      .done            (done[0])
  );

  tb_szp_issue_bench #(
      .NUM_SESSIONS(2)
  ) u_two (
      .clk             (clk),
      .rst             (rst),
      .percent_record  (percent_record),
      .percent_readback(percent_readback),
      .percent_cancel  (percent_cancel),
      .percent_ahead   (percent_ahead),
      .percent_command (percent_command),
      .records_wanted  (records_wanted),
      .errors          (errors[1]),
      .records         (records[1]),
      .shared_slots    (shared_slots[1]),
      .waited          (waited[1]),
      .readbacks       (readbacks[1]),
      .cancels         (cancels[1]),
      .first_cycle     (first_cycle[1]),
      .readback_holds  (readback_holds[1]),
      .command_holds   (command_holds[1]),
      .readbacks_first (readbacks_first[1]),
      .longest_readback(longest_readback[1]),
      .longest_command (longest_command[1]),
      .done            (done[1])
  );

  tb_szp_issue_bench #(
      .NUM_SESSIONS(4)
  ) u_four (
      .clk             (clk),
      .rst             (rst),
      .percent_record  (percent_record),
      .percent_readback(percent_readback),
      .percent_cancel  (percent_cancel),
      .percent_ahead   (percent_ahead),
      .percent_command (percent_command),
      .records_wanted  (records_wanted),
      .errors          (errors[2]),
      .records         (records[2]),
      .shared_slots    (shared_slots[2]),
      .waited          (waited[2]),
      .readbacks       (readbacks[2]),
      .cancels         (cancels[2]),
      .first_cycle     (first_cycle[2]),
      .readback_holds  (readback_holds[2]),
      .command_holds   (command_holds[2]),
      .readbacks_first (readbacks_first[2]),
      .longest_readback(longest_readback[2]),
      .longest_command (longest_command[2]),
      .done            (done[2])
  );

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "issue_slots";
    percent_record = 40;
    percent_readback = 0;
    percent_cancel = 0;
    percent_ahead = 20;
    percent_command = 0;
    percent_reset = 0;
    records_wanted = 20_000;
    case (test_name)
      "issue_slots": ;
      "issue_full":  percent_record = 100;
      "issue_readback": begin
        percent_readback = 60;
        percent_record   = 60;
      end
      "issue_reset": begin
        percent_readback = 30;
        percent_cancel = 20;
        percent_reset = 1;
      end
      "issue_last_beat_hold": begin
        percent_readback = 60;
        percent_cancel = 90;
        percent_record = 30;
        percent_ahead = 97;
        percent_command = 50;
        records_wanted = 5_000;
      end
      "issue_gate_cancel": begin
        percent_readback = 30;
        percent_cancel = 40;
        percent_record = 60;
      end
      default: begin
        $display("ERROR unknown test %s", test_name);
        $fatal(1);
      end
    endcase
    $display("Running %s", test_name);

    resets = 0;
    rst = 1'b1;
    repeat (3) @(negedge clk);
    rst = 1'b0;
    for (int cycle = 0; cycle < WATCHDOG_CYCLES; cycle++) begin
      @(negedge clk);
      if (rst) begin
        rst = 1'b0;
      end else if (percent_reset != 0 && $urandom_range(99) < percent_reset) begin
        rst = 1'b1;
        resets++;
      end
      if (cycle % 20_000 == 0) begin
        $display("cycle %0d: records %0d/%0d/%0d", cycle, records[0], records[1], records[2]);
      end
      if (done[0] && done[1] && done[2] && !rst) break;
    end

    failures = 0;
    for (int bench = 0; bench < BENCHES; bench++) begin
      $display("bench %0d: %0d records, %0d waited for their slot, %0d shared slots, %0d readbacks",
               bench, records[bench], waited[bench], shared_slots[bench], readbacks[bench]);
      $display("bench %0d: %0d gate cancels placed in free slots", bench, cancels[bench]);
      if (percent_command != 0) begin
        $display("bench %0d: %0d readbacks and %0d instrument commands raised the hold", bench,
                 readback_holds[bench], command_holds[bench]);
        $display("bench %0d: %0d held readbacks went ahead of a gate cancel", bench,
                 readbacks_first[bench]);
        $display("bench %0d: longest wait %0d cycles for a readback, %0d for a command", bench,
                 longest_readback[bench], longest_command[bench]);
      end
      $display("bench %0d: %0d records or readbacks in the first cycle after reset", bench,
               first_cycle[bench]);
      failures += errors[bench];
      if (!done[bench]) begin
        $display("ERROR bench %0d did not finish", bench);
        failures++;
      end
      if (shared_slots[bench] == 0 || (bench != 0 && waited[bench] == 0) ||
          (percent_readback != 0 && readbacks[bench] == 0) ||
          (percent_cancel != 0 && cancels[bench] == 0) ||
          (percent_reset != 0 && first_cycle[bench] == 0) ||
          (percent_command != 0 && (readback_holds[bench] == 0 || command_holds[bench] == 0
          || readbacks_first[bench] == 0))) begin
        $display("ERROR bench %0d did not reach its cases", bench);
        failures++;
      end
    end
    if (percent_reset != 0) $display("resets in mid-traffic %0d", resets);
    if (failures != 0) begin
      $display("ERROR %s failed with %0d errors", test_name, failures);
      $fatal(1);
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
