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
    localparam int unsigned ENTRY_W      = 1 + SESSION_W + ACCOUNT_W + GEN_W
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
    // Summary read port
    output logic                                             sweep_read,
    output logic [       ROW_W-1:0]                          sweep_row,
    input  logic [       BANKS-1:0][ROW_HANDLES*ENTRY_W-1:0] sweep_order,
    input  logic [       BANKS-1:0][        ROW_HANDLES-1:0] sweep_exec,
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
  localparam int unsigned MATCH_W = HANDLE_W + GEN_W + ACCOUNT_W;
  localparam int unsigned BUFFER_COUNT_W = $clog2(BUFFER_DEPTH + 1);

  typedef struct packed {
    logic toggle;
    logic [SESSION_W-1:0] session;
    logic [ACCOUNT_W-1:0] account;
    logic [GEN_W-1:0] generation;
  } entry_t;

  typedef struct packed {
    logic [HANDLE_W-1:0] handle;
    logic [GEN_W-1:0] generation;
    logic [ACCOUNT_W-1:0] account;
  } match_t;

  // Lowest set bit, first by bank and then within the bank
  function automatic logic [INDEX_W-1:0] lowest(input logic [STEP_HANDLES-1:0] vector);
    logic [BANKS-1:0] bank_any;
    logic [BANK_W-1:0] bank;
    logic [ROW_HANDLES-1:0] bank_bits;
    logic [GROUP_W-1:0] column;
    for (int b = 0; b < BANKS; b++) begin
      bank_any[b] = |vector[b*ROW_HANDLES+:ROW_HANDLES];
    end
    bank = '0;
    for (int b = BANKS - 1; b >= 0; b--) begin
      if (bank_any[b]) bank = BANK_W'(b);
    end
    bank_bits = vector[32'(bank)*ROW_HANDLES+:ROW_HANDLES];
    column = '0;
    for (int c = ROW_HANDLES - 1; c >= 0; c--) begin
      if (bank_bits[c]) column = GROUP_W'(c);
    end
    if (BANKS > 1) begin
      return INDEX_W'({bank, column});
    end else begin
      return INDEX_W'(column);
    end
  endfunction

  // Target of the sweep
  logic                                        global_q;
  logic   [NUM_SESSIONS-1:0]                   sessions_q;
  logic                                        account_valid_q;
  logic   [   ACCOUNT_W-1:0]                   account_q;

  // Row reads
  logic                                        pending;
  logic   [       ROW_W-1:0]                   pending_row;
  logic                                        rows_left;
  logic                                        load;

  // Rows being emptied into the buffers
  logic   [NUM_SESSIONS-1:0][STEP_HANDLES-1:0] held;
  entry_t [STEP_HANDLES-1:0]                   held_entry;
  logic   [       ROW_W-1:0]                   held_row;
  logic   [NUM_SESSIONS-1:0][STEP_HANDLES-1:0] fresh;
  entry_t [STEP_HANDLES-1:0]                   fresh_entry;

  logic   [NUM_SESSIONS-1:0][     INDEX_W-1:0] pick;
  logic   [NUM_SESSIONS-1:0]                   extract;
  logic   [NUM_SESSIONS-1:0]                   drained;
  logic   [NUM_SESSIONS-1:0]                   buffer_full;
  logic   [NUM_SESSIONS-1:0]                   buffer_empty;
  logic   [NUM_SESSIONS-1:0][STEP_HANDLES-1:0] remaining;
  logic                                        all_drained;
  logic                                        held_any;
  logic   [NUM_SESSIONS-1:0]                   found_q;

  // Take the target at the start
  always_ff @(posedge clk) begin
    if (start) begin
      global_q <= target_global;
      sessions_q <= target_sessions;
      account_valid_q <= target_account_valid;
      account_q <= target_account;
    end
  end

  // Match the row that arrives
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar c = 0; c < ROW_HANDLES; c++) begin : g_column
      localparam int unsigned I = b * ROW_HANDLES + c;
      logic live;
      logic targeted;

      assign fresh_entry[I] = entry_t'(sweep_order[b][c*ENTRY_W+:ENTRY_W]);
      assign live = fresh_entry[I].toggle ^ sweep_exec[b][c];
      assign targeted = global_q || (account_valid_q && fresh_entry[I].account == account_q);

      for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session
        assign fresh[s][I] = live && fresh_entry[I].session == SESSION_W'(s)
            && (targeted || sessions_q[s]);
      end
    end
  end

  // Move one match per session and cycle into its buffer
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_extract
    match_t push_data;
    match_t pop_data;
    logic [BUFFER_COUNT_W-1:0] unused_count;
    logic unused_almost_full;

    assign pick[s] = lowest(held[s]);
    assign extract[s] = (held[s] != '0) && !buffer_full[s];

    always_comb begin
      remaining[s] = held[s];
      remaining[s][pick[s]] = 1'b0;
    end

    // A session is drained when nothing is left after this cycle
    assign drained[s] = (held[s] == '0) || (extract[s] && remaining[s] == '0);

    always_comb begin
      push_data.handle = HANDLE_W'({held_row, pick[s]});
      push_data.generation = held_entry[pick[s]].generation;
      push_data.account = held_entry[pick[s]].account;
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
        .count            (unused_count),
        .almost_full_level(BUFFER_COUNT_W'(BUFFER_DEPTH)),
        .almost_full      (unused_almost_full)
    );

    assign match_valid[s] = !buffer_empty[s];
    assign match_handle[s] = pop_data.handle;
    assign match_generation[s] = pop_data.generation;
    assign match_account[s] = pop_data.account;
  end

  assign all_drained = &drained;
  assign held_any = held != '0;

  // Read the next row once the held one will have drained, and read a row again when it could
  // not be taken
  assign load = pending && all_drained;
  assign sweep_read = start || (pending && (!load || rows_left));
  assign sweep_row = (start || load) ? ((start || !rows_left) ? '0 : pending_row + 1'b1)
      : pending_row;

  always_ff @(posedge clk) begin
    if (rst) begin
      pending <= 1'b0;
      pending_row <= '0;
      rows_left <= 1'b0;
    end else begin
      pending <= sweep_read;
      if (sweep_read) begin
        pending_row <= sweep_row;
      end
      if (start) begin
        rows_left <= ROWS > 1;
      end else if (load && pending_row == ROW_W'(ROWS - 2)) begin
        rows_left <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      held <= '0;
    end else begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        held[s] <= load ? fresh[s] : (extract[s] ? remaining[s] : held[s]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      held_entry <= fresh_entry;
      held_row   <= pending_row;
    end
  end

  assign running = pending || held_any;

  // Keep a session marked from its first match to the end of the sweep. Its buffer can run
  // empty while another session holds a block, and the hold of its s_ord must not lapse then.
  always_ff @(posedge clk) begin
    if (rst || start) begin
      found_q <= '0;
    end else begin
      found_q <= found_q | extract;
    end
  end

  assign match_found = running ? found_q : '0;

endmodule
