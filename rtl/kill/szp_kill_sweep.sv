// Kill sweep of the ownership summary

module szp_kill_sweep
  import szp_pkg::*;
#(
    parameter  int unsigned NUM_SESSIONS = 4,
    parameter  int unsigned NUM_ACCOUNTS = 4096,
    parameter  int unsigned NUM_HANDLES  = 65536,
    parameter  int unsigned BUFFER_DEPTH = 8,
    localparam int unsigned ACCOUNT_W    = (NUM_ACCOUNTS > 1) ? $clog2(NUM_ACCOUNTS) : 1,
    localparam int unsigned BANKS        = (NUM_HANDLES >= 512) ? 16 : 1,
    localparam int unsigned ROW_HANDLES  = (NUM_HANDLES >= 512) ? 32 : NUM_HANDLES,
    localparam int unsigned STEP_HANDLES = BANKS * ROW_HANDLES,
    localparam int unsigned ROWS         = NUM_HANDLES / STEP_HANDLES,
    localparam int unsigned ROW_W        = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned ENTRY_W      = 1 + SESSION_W + ACCOUNT_W + GEN_W + 1
) (
    input  logic                                             clk,
    input  logic                                             rst,
    // Target, sampled at start
    input  logic                                             start,
    input  logic                                             target_global,
    input  logic [NUM_SESSIONS-1:0]                          target_sessions,
    input  logic                                             target_account_valid,
    input  logic [   ACCOUNT_W-1:0]                          target_account,
    output logic                                             running,
    // Summary read port, one register copy per bank
    output logic [       BANKS-1:0]                          sweep_read,
    output logic [       BANKS-1:0][           ROW_W-1:0]    sweep_row,
    input  logic [       BANKS-1:0][ROW_HANDLES*ENTRY_W-1:0] sweep_order,
    input  logic [       BANKS-1:0][        ROW_HANDLES-1:0] sweep_exec,
    input  logic [       BANKS-1:0][        ROW_HANDLES-1:0] sweep_answer,
    // Match buffers, one per session
    input  logic [NUM_SESSIONS-1:0]                          match_pop,
    output logic [NUM_SESSIONS-1:0]                          match_found,
    output logic [NUM_SESSIONS-1:0]                          match_valid,
    output logic [NUM_SESSIONS-1:0][           HANDLE_W-1:0] match_handle,
    output logic [NUM_SESSIONS-1:0][              GEN_W-1:0] match_generation,
    output logic [NUM_SESSIONS-1:0][          ACCOUNT_W-1:0] match_account
);

  localparam int unsigned INDEX_W = $clog2(STEP_HANDLES);
  localparam int unsigned GROUP_W = (ROW_HANDLES > 1) ? $clog2(ROW_HANDLES) : 1;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned VISIT_W = ROW_W + 1;
  localparam int unsigned MATCH_W = HANDLE_W + GEN_W + ACCOUNT_W;
  localparam int unsigned BUFFER_COUNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam logic [VISIT_W-1:0] END_ROW = VISIT_W'(ROWS);
  localparam int unsigned REREAD_LEVEL = 2;
  localparam bit START_AHEAD = ROWS > 1;

  typedef struct packed {
    logic toggle;
    logic [SESSION_W-1:0] session;
    logic [ACCOUNT_W-1:0] account;
    logic [GEN_W-1:0] generation;
    logic requested;
  } entry_t;

  typedef struct packed {
    logic [ACCOUNT_W-1:0] account;
    logic [GEN_W-1:0] generation;
  } detail_t;

  typedef struct packed {
    logic [HANDLE_W-1:0] handle;
    logic [GEN_W-1:0] generation;
    logic [ACCOUNT_W-1:0] account;
  } match_t;

  typedef logic [BANKS-1:0][ROW_HANDLES-1:0] row_bits_t;

  // Target of the sweep
  logic                                       global_q;
  logic      [NUM_SESSIONS-1:0]               sessions_q;
  logic                                       account_valid_q;
  logic      [   ACCOUNT_W-1:0]               account_q;
  logic      [NUM_SESSIONS-1:0]               can_match;

  // Row asked for, its read one cycle later and its arrival one cycle after that
  logic      [NUM_SESSIONS-1:0]               want_visit;
  logic      [NUM_SESSIONS-1:0]               want_reread;
  logic      [NUM_SESSIONS-1:0]               want_urgent;
  logic      [NUM_SESSIONS-1:0]               want_first;
  logic      [       ROW_W-1:0]               lowest_row;
  logic      [       ROW_W-1:0]               turn_row;
  logic      [   SESSION_W-1:0]               turn;
  logic      [   SESSION_W-1:0]               turn_next;
  logic                                       turn_found;
  logic      [       ROW_W-1:0]               refill_row;
  logic                                       phase;
  logic      [       ROW_W-1:0]               chosen_row;
  logic      [NUM_SESSIONS-1:0][   ROW_W-1:0] want_row;
  logic                                       chosen_valid;
  logic      [NUM_SESSIONS-1:0]               visit_grant;
  logic                                       ask_valid;
  logic      [       ROW_W-1:0]               ask_row;
  logic                                       issue_valid;
  logic      [       ROW_W-1:0]               issue_row;
  logic      [NUM_SESSIONS-1:0]               issue_visit;
  logic      [       BANKS-1:0]               copy_valid;
  logic                                       latest_valid;
  logic      [       ROW_W-1:0]               latest_row;
  logic                                       arrive_valid;
  logic      [       ROW_W-1:0]               arrive_row;
  logic      [NUM_SESSIONS-1:0]               arrive_visit;
  logic      [STEP_HANDLES*ENTRY_W-1:0]       row_order;
  logic      [    STEP_HANDLES-1:0]           row_exec;
  logic      [    STEP_HANDLES-1:0]           row_answer;
  logic      [NUM_SESSIONS-1:0][STEP_HANDLES-1:0] fresh;

  // Last row that arrived, shared by every session
  detail_t                                    stored_detail   [STEP_HANDLES];
  logic                                       stored_valid;
  logic      [       ROW_W-1:0]               stored_row;

  // Position of each session
  logic      [NUM_SESSIONS-1:0]               active;
  logic      [NUM_SESSIONS-1:0]               finished;
  logic      [NUM_SESSIONS-1:0]               sweeping;
  logic      [NUM_SESSIONS-1:0][ VISIT_W-1:0] visit;
  row_bits_t [NUM_SESSIONS-1:0]               held;
  logic      [NUM_SESSIONS-1:0][   ROW_W-1:0] held_row;
  logic      [NUM_SESSIONS-1:0]               holding;
  logic      [NUM_SESSIONS-1:0]               drained;
  logic      [NUM_SESSIONS-1:0]               accept;
  logic      [NUM_SESSIONS-1:0]               squash;
  logic      [NUM_SESSIONS-1:0]               stored_here;
  logic      [NUM_SESSIONS-1:0]               arriving_here;
  logic      [NUM_SESSIONS-1:0]               extract;
  logic      [NUM_SESSIONS-1:0][HANDLE_W-1:0] extract_handle;
  logic      [NUM_SESSIONS-1:0]               buffer_full;
  logic      [NUM_SESSIONS-1:0]               buffer_empty;
  logic      [NUM_SESSIONS-1:0]               found_q;

  // Take the target at the start
  always_ff @(posedge clk) begin
    if (start) begin
      global_q <= target_global;
      sessions_q <= target_sessions;
      account_valid_q <= target_account_valid;
      account_q <= target_account;
    end
  end

  assign can_match = (target_global || target_account_valid) ? '1 : target_sessions;

  assign row_order  = sweep_order;
  assign row_exec   = sweep_exec;
  assign row_answer = sweep_answer;

  // Match the row that arrives, and give no match in a cycle without one. The loops over the
  // handles stay loops in the simulation model, which keeps its compile small, and the match
  // runs only in the cycles that use it.
  always_comb begin
    fresh = '0;
    if (arrive_valid) begin
      for (int i = 0; i < STEP_HANDLES; i++) begin
        // The generation is kept with the stored row, not matched
        /* verilator lint_off UNUSEDSIGNAL */
        automatic entry_t entry;
        /* verilator lint_on UNUSEDSIGNAL */
        automatic logic   live;
        automatic logic   targeted;

        entry = entry_t'(row_order[i*ENTRY_W+:ENTRY_W]);
        // Skip an order with a cancel pending, whose gate cancel L would drop
        live = (entry.toggle ^ row_exec[i]) && !(entry.requested ^ row_answer[i]);
        targeted = global_q || (account_valid_q && entry.account == account_q);
        for (int s = 0; s < NUM_SESSIONS; s++) begin
          fresh[s][i] = live && entry.session == SESSION_W'(s) && (targeted || sessions_q[s]);
        end
      end
    end
  end

  // Keep the last row for the sessions that hold matches in it
  always_ff @(posedge clk) begin
    if (arrive_valid) begin
      for (int i = 0; i < STEP_HANDLES; i++) begin
        stored_detail[i] <= detail_t'(row_order[i*ENTRY_W+1+:$bits(detail_t)]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      stored_valid <= 1'b0;
      stored_row   <= '0;
    end else if (arrive_valid) begin
      stored_valid <= 1'b1;
      stored_row   <= arrive_row;
    end
  end

  // Serve the lowest row wanted every other cycle, so that a session a few rows behind catches
  // up and then shares the reads. In the other cycles the sessions take turns, so that a session
  // between a far lowest and a far highest one is never left without reads.
  assign want_first = want_visit | want_urgent;

  always_comb begin
    lowest_row = '1;
    refill_row = '1;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (want_first[s] && want_row[s] < lowest_row) lowest_row = want_row[s];
      if (want_reread[s] && want_row[s] < refill_row) refill_row = want_row[s];
    end
  end

  always_comb begin
    int unsigned s;
    turn_found = 1'b0;
    turn_next  = turn;
    turn_row   = '0;
    for (int step = 0; step < NUM_SESSIONS; step++) begin
      s = 32'(turn) + 32'(step);
      if (s >= NUM_SESSIONS) s = s - NUM_SESSIONS;
      if (!turn_found && want_first[s]) begin
        turn_found = 1'b1;
        turn_row   = want_row[s];
        turn_next  = (s + 1 == NUM_SESSIONS) ? '0 : SESSION_W'(s + 1);
      end
    end
  end

  // A session that reads its held row again to refill its buffer waits for a cycle that no
  // other session needs, unless its buffer runs low, because each such read yields a single
  // match while other reads move the stored row on.
  always_comb begin
    if (want_first != '0) begin
      chosen_row = phase ? turn_row : lowest_row;
    end else begin
      chosen_row = refill_row;
    end
  end

  assign chosen_valid = (want_first | want_reread) != '0;

  // Ask for row 1 in the cycle of the start, whose own read of row 0 needs no request
  assign ask_valid = start ? START_AHEAD : chosen_valid;
  assign ask_row = start ? ROW_W'(START_AHEAD) : chosen_row;

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_grant
    assign visit_grant[s] = !start && want_visit[s] && want_row[s] == chosen_row;
  end

  // Register the read in one copy per bank, each driving only its own bank's tiles. A start
  // finds no read in flight, so every copy then holds row 0.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_copy
    logic [ROW_W:0] copy_q;

    szp_kill_copy #(
        .WIDTH(ROW_W + 1)
    ) u_copy (
        .clk(clk),
        .rst(rst),
        .d  ({ask_valid, ask_valid ? ask_row : ROW_W'(0)}),
        .q  (copy_q)
    );

    assign copy_valid[bank] = copy_q[ROW_W];
    assign sweep_row[bank]  = copy_q[ROW_W-1:0];
    assign sweep_read[bank] = start || copy_valid[bank];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      phase <= 1'b0;
      turn <= '0;
      issue_valid <= 1'b0;
      issue_row <= '0;
      issue_visit <= '0;
      arrive_valid <= 1'b0;
      arrive_row <= '0;
      arrive_visit <= '0;
    end else begin
      phase <= !phase;
      if (phase && turn_found && !start) turn <= turn_next;
      issue_valid <= ask_valid;
      issue_row <= ask_row;
      issue_visit <= start ? (can_match & {NUM_SESSIONS{START_AHEAD}}) : visit_grant;
      arrive_valid <= start || issue_valid;
      arrive_row <= start ? '0 : issue_row;
      arrive_visit <= start ? can_match : issue_visit;
    end
  end

  // Latest row known to reach the stored row, from the read in flight, the arrival or the store
  always_comb begin
    if (issue_valid) begin
      latest_valid = 1'b1;
      latest_row   = issue_row;
    end else if (arrive_valid) begin
      latest_valid = 1'b1;
      latest_row   = arrive_row;
    end else begin
      latest_valid = stored_valid;
      latest_row   = stored_row;
    end
  end

  // Walk each session through the rows
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_walk
    logic      [         BANKS-1:0] bank_any;
    logic      [         BANKS-1:0] bank_first;
    logic      [   ROW_HANDLES-1:0] bank_bits;
    logic      [   ROW_HANDLES-1:0] column_first;
    logic      [        BANK_W-1:0] pick_bank;
    logic      [       GROUP_W-1:0] pick_column;
    row_bits_t                      remaining;
    row_bits_t                      kept;
    detail_t                        picked;
    match_t                         push_data;
    match_t                         pop_data;
    logic      [BUFFER_COUNT_W-1:0] buffer_count;
    logic                           unused_almost_full;

    assign holding[s] = held[s] != '0;
    assign stored_here[s] = stored_valid && stored_row == held_row[s];
    assign arriving_here[s] = arrive_valid && arrive_row == held_row[s];

    // Ask for the next row, or for the held row again once another row is on its way to replace
    // it. A row asked for now is read in the next cycle.
    assign want_visit[s] = active[s] && !holding[s] && visit[s] != END_ROW;
    assign finished[s] = visit[s] == END_ROW && !holding[s] && !issue_visit[s] && !arrive_visit[s];
    assign want_reread[s] = holding[s] && !(latest_valid && latest_row == held_row[s])
        && !buffer_full[s];
    assign want_urgent[s] = want_reread[s] && buffer_count <= BUFFER_COUNT_W'(REREAD_LEVEL);
    assign want_row[s] = holding[s] ? held_row[s] : visit[s][ROW_W-1:0];

    // Pick the lowest held match, first by bank and then within the bank
    for (genvar b = 0; b < BANKS; b++) begin : g_bank_any
      assign bank_any[b] = held[s][b] != '0;
    end

    assign bank_first = bank_any & (~bank_any + 1'b1);

    always_comb begin
      bank_bits = '0;
      pick_bank = '0;
      for (int b = 0; b < BANKS; b++) begin
        bank_bits = bank_bits | (held[s][b] & {ROW_HANDLES{bank_first[b]}});
        if (bank_first[b]) pick_bank = BANK_W'(b);
      end
    end

    assign column_first = bank_bits & (~bank_bits + 1'b1);

    always_comb begin
      pick_column = '0;
      for (int c = 0; c < ROW_HANDLES; c++) begin
        if (column_first[c]) pick_column = GROUP_W'(c);
      end
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_remaining
      assign remaining[b] = held[s][b] & ~(column_first &{ROW_HANDLES{bank_first[b]}});
    end

    // Move one match a cycle into the buffer while the held row is stored
    assign extract[s] = holding[s] && stored_here[s] && !buffer_full[s];
    assign picked = stored_detail[INDEX_W'({pick_bank, pick_column})];

    assign extract_handle[s] = HANDLE_W'({held_row[s], INDEX_W'({pick_bank, pick_column})});

    always_comb begin
      push_data.handle = extract_handle[s];
      push_data.generation = picked.generation;
      push_data.account = picked.account;
    end

    szp_fifo #(
        .DEPTH(BUFFER_DEPTH),
        .WIDTH(MATCH_W)
    ) u_buffer (
        .clk              (clk),
        .rst              (rst),
        .push             (extract[s]),
        .push_data        (push_data),
        .full             (buffer_full[s]),
        .pop              (match_pop[s]),
        .pop_data         (pop_data),
        .empty            (buffer_empty[s]),
        .count            (buffer_count),
        .almost_full_level(BUFFER_COUNT_W'(BUFFER_DEPTH)),
        .almost_full      (unused_almost_full)
    );

    assign match_valid[s] = !buffer_empty[s];
    assign match_handle[s] = pop_data.handle;
    assign match_generation[s] = pop_data.generation;
    assign match_account[s] = pop_data.account;

    // Drop held matches that a new read of the row no longer shows live. The order ended, and
    // its handle may already belong to an order that is not a target.
    always_comb begin
      kept = extract[s] ? remaining : held[s];
      if (arriving_here[s]) begin
        kept = kept & fresh[s];
      end
    end

    // Take a first visit when nothing of the held row is left after this cycle. Otherwise the
    // row was read ahead of the held one and is read again later.
    assign drained[s] = !holding[s] || (extract[s] && remaining == '0);
    assign accept[s]  = arrive_visit[s] && drained[s];
    assign squash[s]  = arrive_visit[s] && !drained[s];

    always_ff @(posedge clk) begin
      if (rst) begin
        held[s] <= '0;
        held_row[s] <= '0;
      end else if (accept[s]) begin
        held[s] <= fresh[s];
        held_row[s] <= arrive_row;
      end else begin
        held[s] <= kept;
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        active[s] <= 1'b0;
        visit[s]  <= '0;
      end else if (start) begin
        active[s] <= can_match[s];
        visit[s]  <= can_match[s] ? VISIT_W'(START_AHEAD ? 2 : 1) : '0;
      end else begin
        if (finished[s]) begin
          active[s] <= 1'b0;
        end
        // Keep the walk at the first of two dropped visits, whose second arrives a cycle later
        if (squash[s] && VISIT_W'(arrive_row) < visit[s]) begin
          visit[s] <= VISIT_W'(arrive_row);
        end else if (visit_grant[s]) begin
          visit[s] <= visit[s] + 1'b1;
        end
      end
    end
  end

  assign sweeping = active & ~finished;
  assign running  = (sweeping != '0) || issue_valid || arrive_valid;

  // Keep a session marked from its first match until its own sweep ends, so that the hold of
  // its s_ord does not lapse while its buffer is empty between two rows.
  always_ff @(posedge clk) begin
    if (rst || start) begin
      found_q <= '0;
    end else begin
      found_q <= found_q | extract;
    end
  end

  assign match_found = found_q & sweeping;

endmodule
