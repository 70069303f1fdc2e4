// Kill sweep checks

module szp_kill_sweep_chk
  import szp_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS = 4,
    parameter int unsigned ROWS = 128,
    parameter int unsigned STEP_HANDLES = 512,
    parameter int unsigned VISIT_W = 8,
    parameter int unsigned BANKS = 16
) (
    input logic                                      clk,
    input logic                                      rst,
    input logic                                      start,
    input logic                                      running,
    input logic [       BANKS-1:0]                   sweep_read,
    input logic [       BANKS-1:0][     VISIT_W-2:0] sweep_row,
    input logic [NUM_SESSIONS-1:0]                   extract,
    input logic [NUM_SESSIONS-1:0][    HANDLE_W-1:0] extract_handle,
    input logic [NUM_SESSIONS-1:0]                   accept,
    input logic [     VISIT_W-2:0]                   arrive_row,
    input logic [NUM_SESSIONS-1:0][STEP_HANDLES-1:0] held,
    input logic [NUM_SESSIONS-1:0][     VISIT_W-1:0] visit,
    input logic [NUM_SESSIONS-1:0][STEP_HANDLES-1:0] fresh,
    input logic [NUM_SESSIONS-1:0]                   holding,
    input logic [NUM_SESSIONS-1:0]                   buffer_full,
    input logic [NUM_SESSIONS-1:0]                   sweeping
);

  // Cycles since the start, matches found and cycles stalled on a full buffer, per session
  int unsigned elapsed;
  int unsigned found_count[NUM_SESSIONS];
  int unsigned stall_count[NUM_SESSIONS];
  int unsigned total_found;

  always_ff @(posedge clk) begin
    if (rst || start) begin
      elapsed <= 0;
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        found_count[s] <= 0;
        stall_count[s] <= 0;
      end
    end else begin
      elapsed <= elapsed + 1;
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        if (accept[s]) found_count[s] <= found_count[s] + $countones(fresh[s]);
        if (holding[s] && buffer_full[s]) stall_count[s] <= stall_count[s] + 1;
      end
    end
  end

  always_comb begin
    total_found = 0;
    for (int s = 0; s < NUM_SESSIONS; s++) total_found += found_count[s];
  end

  logic [NUM_SESSIONS-1:0]               seen;
  logic [NUM_SESSIONS-1:0][HANDLE_W-1:0] last_handle;

  // Track the last match of each session in this sweep
  always_ff @(posedge clk) begin
    if (rst || start) begin
      seen <= '0;
    end else begin
      seen <= seen | extract;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (extract[s]) last_handle[s] <= extract_handle[s];
    end
  end

  // Check that every bank's copy carries the same read, and that a start reads row 0
  for (genvar bank = 1; bank < BANKS; bank++) begin : g_copy
    assert property (@(posedge clk) disable iff (rst)
        sweep_read[bank] == sweep_read[0] && sweep_row[bank] == sweep_row[0])
    else $error("szp_kill_sweep_chk: bank %0d reads another row than bank 0", bank);
  end

  assert property (@(posedge clk) disable iff (rst) start |-> sweep_row[0] == '0)
  else $error("szp_kill_sweep_chk: the sweep starts on row %0d", sweep_row[0]);

  logic [NUM_SESSIONS-1:0][VISIT_W-1:0] next_row;

  // Track the next row each session must take
  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (rst || start) next_row[s] <= '0;
      else if (accept[s]) next_row[s] <= VISIT_W'(arrive_row) + 1'b1;
    end
  end

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session
    // Check that a session takes every row once and in order, also when visits in flight are
    // dropped
    assert property (@(posedge clk) disable iff (rst)
        accept[s] |-> VISIT_W'(arrive_row) == next_row[s])
    else
      $error("szp_kill_sweep_chk: session %0d took row %0d when row %0d was due", s, arrive_row,
             next_row[s]);

    // Check the handle order within a sweep
    assert property (@(posedge clk) disable iff (rst)
        extract[s] && seen[s] |-> extract_handle[s] > last_handle[s])
    else
      $error(
          "szp_kill_sweep_chk: session %0d found handle %0d after handle %0d",
          s,
          extract_handle[s],
          last_handle[s]
      );

    // Check that held matches only leave, except when a new row is taken
    assert property (@(posedge clk) disable iff (rst) !accept[s] |=> (held[s] & ~$past(
        held[s]
    )) == '0)
    else $error("szp_kill_sweep_chk: session %0d gained a match outside a row load", s);

    // Check the cycle of each row a session takes: never before start plus the row, and exactly
    // then while no session has found a match in an earlier row
    assert property (@(posedge clk) disable iff (rst) accept[s] |-> 32'(arrive_row) <= elapsed)
    else
      $error(
          "szp_kill_sweep_chk: session %0d took row %0d read %0d cycles after the start", s,
          arrive_row, elapsed);

    assert property (@(posedge clk) disable iff (rst)
        accept[s] && total_found == 0 |-> 32'(arrive_row) == elapsed)
    else
      $error(
          "szp_kill_sweep_chk: session %0d took row %0d read %0d cycles after the start with no match before it",
          s, arrive_row, elapsed);

    assert property (@(posedge clk) disable iff (rst) 32'(visit[s]) <= ROWS)
    else $error("szp_kill_sweep_chk: session %0d visits row %0d", s, visit[s]);

    assert property (@(posedge clk) disable iff (rst) !running |-> held[s] == '0)
    else $error("szp_kill_sweep_chk: session %0d holds matches with the sweep over", s);

    // Check the last block against the sweep's share of the bound in the specification, with
    // the cycles the session stalled on its own full buffer in place of its pacing term
    assert property (@(posedge clk) disable iff (rst) $fell(sweeping[s]) |->
        elapsed <= 4 + (NUM_SESSIONS + 1) * (ROWS + 1) + 4 * total_found
        + (NUM_SESSIONS + 3) * found_count[s] + stall_count[s])
    else
      $error(
          "szp_kill_sweep_chk: session %0d read its last block %0d cycles after the start, %0d found of %0d, %0d stalled",
          s,
          elapsed,
          found_count[s],
          total_found,
          stall_count[s]
      );
  end

endmodule

bind szp_kill_sweep szp_kill_sweep_chk #(
    .NUM_SESSIONS(NUM_SESSIONS),
    .ROWS        (ROWS),
    .STEP_HANDLES(STEP_HANDLES),
    .VISIT_W     (VISIT_W),
    .BANKS       (BANKS)
) u_kill_sweep_chk (
    .clk           (clk),
    .rst           (rst),
    .start         (start),
    .running       (running),
    .sweep_read    (sweep_read),
    .sweep_row     (sweep_row),
    .extract       (extract),
    .extract_handle(extract_handle),
    .accept        (accept),
    .arrive_row    (arrive_row),
    .held          (held),
    .visit         (visit),
    .fresh         (fresh),
    .holding       (holding),
    .buffer_full   (buffer_full),
    .sweeping      (sweeping)
);
