// Kill verdict

module szp_kill_verdict
  import szp_pkg::*;
#(
    parameter  int unsigned NUM_SESSIONS = 4,
    parameter  int unsigned NUM_ACCOUNTS = 4096,
    localparam int unsigned ACCOUNT_W    = (NUM_ACCOUNTS > 1) ? $clog2(NUM_ACCOUNTS) : 1
) (
    input  logic                                          clk,
    input  logic                                          rst,
           szp_slot_if.unit                               slot,
    input  logic                                          global_killed,
    input  logic                       [NUM_SESSIONS-1:0] session_killed,
    input  logic                                          account_valid,
    input  logic                                          account_kill,
    input  logic                       [   ACCOUNT_W-1:0] account,
           szp_verdict_if.checker_port                    verdict,
    output logic                                          report_killed,
    output logic                                          init_busy
);

  // A kill seen in cycle e governs records completing at e + KILL_DELAY - 1 or later, so a
  // record completing at T needs the state of cycle T - GOVERN_LAG.
  localparam int unsigned GOVERN_LAG = KILL_DELAY - 1;
  localparam int unsigned MAX_AGE = 4;
  localparam int unsigned HISTORY = GOVERN_LAG + MAX_AGE;
  localparam int unsigned AGE_W = 3;

  typedef struct packed {
    logic valid;
    logic kill;
    logic [ACCOUNT_W-1:0] account;
  } account_event_t;

  logic           [    STAMP_W-1:0]                   cycle;
  logic           [    STAMP_W-1:0]                   age_stamp;
  logic           [      AGE_W-1:0]                   age;
  logic           [      HISTORY:1]                   global_history;
  logic           [      HISTORY:1][NUM_SESSIONS-1:0] session_history;
  account_event_t [      HISTORY:0]                   account_line;

  logic                                               governed;
  logic                                               state_killed;
  logic                                               forward_hit;
  logic                                               forward_kill;
  logic                                               state_killed_q;
  logic                                               forward_hit_q;
  logic                                               forward_kill_q;
  logic                                               governed_q;
  logic           [STAGE_VERDICT:2]                   killed_q;

  // Refusing reports, judged at S and carried to L+1
  logic           [    STAMP_W-1:0]                   report_age_stamp;
  logic           [      AGE_W-1:0]                   report_age;
  logic                                               report_governed;
  logic                                               report_state_killed;
  logic                                               report_forward_hit;
  logic                                               report_forward_kill;
  logic                                               report_governed_q;
  logic                                               report_state_killed_q;
  logic                                               report_forward_hit_q;
  logic                                               report_forward_kill_q;
  logic                                               report_table_killed;
  logic           [ STAGE_LEDGER+1:2]                   report_killed_q;

  logic                                               table_killed;
  logic                                               init_write;
  logic           [  ACCOUNT_W-1:0]                   init_row;
  logic                                               table_write;
  logic           [  ACCOUNT_W-1:0]                   table_row;
  logic                                               table_value;

  // Count cycles like the framers' launch stamps
  always_ff @(posedge clk) begin
    if (rst) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 1'b1;
    end
  end

  // Age of the record at its slot, S - T
  assign age_stamp = cycle - (slot.ord_launch - STAMP_W'(DECISION_LATENCY));
  assign age = (age_stamp >= STAMP_W'(MAX_AGE)) ? AGE_W'(MAX_AGE)
      : (age_stamp == '0) ? AGE_W'(1) : AGE_W'(age_stamp);

  assign report_age_stamp = cycle - (slot.exe_launch - STAMP_W'(DECISION_LATENCY));
  assign report_age = (report_age_stamp >= STAMP_W'(MAX_AGE)) ? AGE_W'(MAX_AGE)
      : (report_age_stamp == '0) ? AGE_W'(1) : AGE_W'(report_age_stamp);

  // Keep the global and session kill state of the last cycles
  always_ff @(posedge clk) begin
    if (rst) begin
      global_history  <= '0;
      session_history <= '0;
    end else begin
      global_history  <= {global_history[HISTORY-1:1], global_killed};
      session_history <= {session_history[HISTORY-1:1], session_killed};
    end
  end

  // Delay account commands on their way into the table
  always_comb begin
    account_line[0] = '{valid: account_valid, kill: account_kill, account: account};
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      account_line[HISTORY:1] <= '0;
    end else begin
      account_line[HISTORY:1] <= account_line[HISTORY-1:0];
    end
  end

  // Select the state that governed the record's completion
  assign governed = slot.ord_valid && !slot.ord.flags[FLAG_GATE_CANCEL]
      && (slot.ord.msg_type == TYPE_NEW || slot.ord.msg_type == TYPE_REPLACE);

  always_comb begin
    state_killed = global_history[GOVERN_LAG+32'(age)];
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (slot.session == SESSION_W'(s) && session_history[GOVERN_LAG+32'(age)][s]) begin
        state_killed = 1'b1;
      end
    end
  end

  // Forward account commands not yet in the table; the newest one governing the record wins
  always_comb begin
    forward_hit  = 1'b0;
    forward_kill = 1'b0;
    for (int position = HISTORY; position > GOVERN_LAG; position--) begin
      if (position >= GOVERN_LAG + 32'(age) && account_line[position].valid
          && account_line[position].account == slot.ord.account[ACCOUNT_W-1:0]) begin
        forward_hit  = 1'b1;
        forward_kill = account_line[position].kill;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      governed_q <= 1'b0;
      killed_q   <= '0;
    end else begin
      governed_q <= governed;
      killed_q <= {
        killed_q[STAGE_VERDICT-1:2],
        governed_q && (state_killed_q || (forward_hit_q ? forward_kill_q : table_killed))
      };
    end
  end

  always_ff @(posedge clk) begin
    state_killed_q <= state_killed;
    forward_hit_q  <= forward_hit;
    forward_kill_q <= forward_kill;
  end

  // Judge a refusing report against the kill state that governs it, for a gate cancel after a
  // refused cancel. The report's account and session equal its order's when it takes effect.
  assign report_governed = slot.exe_valid && slot.exe_reason == REASON_NONE
      && (slot.exe.msg_type == EXEC_CANCEL_REJECTED || slot.exe.msg_type == EXEC_REPLACE_REJECTED);

  always_comb begin
    report_state_killed = global_history[GOVERN_LAG+32'(report_age)];
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (slot.session == SESSION_W'(s) && session_history[GOVERN_LAG+32'(report_age)][s]) begin
        report_state_killed = 1'b1;
      end
    end
  end

  always_comb begin
    report_forward_hit  = 1'b0;
    report_forward_kill = 1'b0;
    for (int position = HISTORY; position > GOVERN_LAG; position--) begin
      if (position >= GOVERN_LAG + 32'(report_age) && account_line[position].valid
          && account_line[position].account == slot.exe.account[ACCOUNT_W-1:0]) begin
        report_forward_hit  = 1'b1;
        report_forward_kill = account_line[position].kill;
      end
    end
  end

  always_ff @(posedge clk) begin
    report_state_killed_q <= report_state_killed;
    report_forward_hit_q  <= report_forward_hit;
    report_forward_kill_q <= report_forward_kill;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      report_governed_q <= 1'b0;
      report_killed_q   <= '0;
    end else begin
      report_governed_q <= report_governed;
      report_killed_q <= {
        report_killed_q[STAGE_LEDGER:2],
        report_governed_q && (report_state_killed_q
            || (report_forward_hit_q ? report_forward_kill_q : report_table_killed))
      };
    end
  end

  assign report_killed = report_killed_q[STAGE_LEDGER+1];

  // Clear the account table after reset
  always_ff @(posedge clk) begin
    if (rst) begin
      init_write <= 1'b1;
      init_row   <= '0;
    end else if (init_write) begin
      init_write <= init_row != ACCOUNT_W'(NUM_ACCOUNTS - 1);
      init_row   <= init_row + 1'b1;
    end
  end

  assign init_busy   = init_write;
  assign table_write = init_write || account_line[HISTORY].valid;
  assign table_row   = init_write ? init_row : account_line[HISTORY].account;
  assign table_value = !init_write && account_line[HISTORY].kill;

  szp_ram_1r1w #(
      .DEPTH(NUM_ACCOUNTS),
      .WIDTH(1)
  ) u_accounts (
      .clk    (clk),
      .rst    (rst),
      .rd_en  (governed),
      .rd_addr(slot.ord.account[ACCOUNT_W-1:0]),
      .rd_data(table_killed),
      .wr_en  (table_write),
      .wr_addr(table_row),
      .wr_data(table_value)
  );

  // Second copy of the table for the execution lane
  szp_ram_1r1w #(
      .DEPTH(NUM_ACCOUNTS),
      .WIDTH(1)
  ) u_report_accounts (
      .clk    (clk),
      .rst    (rst),
      .rd_en  (report_governed),
      .rd_addr(slot.exe.account[ACCOUNT_W-1:0]),
      .rd_data(report_table_killed),
      .wr_en  (table_write),
      .wr_addr(table_row),
      .wr_data(table_value)
  );

  // Present the verdict at stage 9, alike for every accept combination
  assign verdict.reason = {4{killed_q[STAGE_VERDICT] ? REASON_KILLED : REASON_NONE}};

endmodule
