// Staged limit entry writes and reads

module szp_config_stage
  import szp_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS = 4,
    parameter int unsigned NUM_ACCOUNTS = 4096,
    parameter int unsigned NUM_INSTRUMENTS = 32768,
    // Tables whose rows arrive a cycle later, because they take every access a cycle ahead
    parameter logic [3:0] TABLES_AHEAD = 4'b0000
) (
    input logic clk,
    input logic rst,

    input logic start_write,
    input logic start_read,
    input logic [31:0] table_select,
    input logic [31:0] index,
    input logic [LIMIT_ENTRY_W-1:0] entry,
    output logic busy,
    output logic [3:0] error,
    output logic result_valid,
    output logic [LIMIT_ENTRY_W-1:0] result,

    input logic [EPOCH_W-1:0] committed,
    input logic commit,
    input logic hold,

    output logic [3:0] access_request,
    output logic access_write,
    output logic access_version,
    output logic [EPOCH_W-1:0] access_tag,
    input logic [3:0] access_grant,
    input logic [EPOCH_W-1:0] stored_tag[4][2],
    input logic [LIMIT_ENTRY_W-1:0] stored_data[4][2]
);
  localparam logic [3:0] ERROR_NONE = 4'd0;
  localparam logic [3:0] ERROR_INDEX = 4'd1;
  localparam logic [3:0] ERROR_TICK = 4'd2;
  localparam logic [3:0] ERROR_TABLE = 4'd3;
  localparam int unsigned HALF_W = EPOCH_W / 2;

  typedef enum logic [3:0] {
    IDLE,
    CHECK,
    TICK_WAIT,
    HOLD_WAIT,
    TAG_HIGH,
    FETCH,
    ARRIVE,
    LATCH,
    DECIDE,
    STORE
  } state_e;

  state_e state;
  logic writing;
  logic [TABLE_SEL_W-1:0] target_table;
  logic index_in_range;

  // Only the tick constants are checked here
  /* verilator lint_off UNUSEDSIGNAL */
  instrument_limits_t instrument_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tick_start;
  logic tick_done;
  logic tick_consistent;
  logic [HALF_W:0] tag_low;
  logic [HALF_W-1:0] tag_high;
  logic [EPOCH_W-1:0] fetched_tag[2];
  logic [LIMIT_ENTRY_W-1:0] fetched_data[2];
  logic [1:0] current_select;
  logic target_version;

  assign target_table = table_select[TABLE_SEL_W-1:0];
  assign instrument_entry = instrument_limits_t'(entry[$bits(instrument_limits_t)-1:0]);

  // Index range per table
  always_comb begin
    case (target_table)
      TABLE_ACCOUNT: index_in_range = index < 32'(NUM_ACCOUNTS);
      TABLE_INSTRUMENT: index_in_range = index < 32'(NUM_INSTRUMENTS);
      TABLE_SESSION: index_in_range = index < 32'(NUM_SESSIONS);
      default: index_in_range = index == '0;
    endcase
  end

  // Tick constants are checked before anything is written
  assign tick_start = state == CHECK && writing && table_select == 32'(TABLE_INSTRUMENT)
      && index_in_range && instrument_entry.tick_odd != '0;

  szp_config_tick_check u_tick_check (
      .clk(clk),
      .rst(rst),
      .start(tick_start),
      .tick_odd(instrument_entry.tick_odd),
      .tick_inverse(instrument_entry.tick_inverse),
      .tick_bound(instrument_entry.tick_bound),
      .done(tick_done),
      .consistent(tick_consistent)
  );

  // Register both versions of the row as it arrives from the table
  always_ff @(posedge clk) begin
    if (state == LATCH) begin
      fetched_tag  <= stored_tag[target_table];
      fetched_data <= stored_data[target_table];
    end
  end

  // Version the committed epoch uses, from the registered rows
  szp_config_version_select u_select (
      .tag_0 (fetched_tag[0]),
      .tag_1 (fetched_tag[1]),
      .epoch (committed),
      .select(current_select)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= IDLE;
      busy  <= 1'b0;
      error <= ERROR_NONE;
    end else begin
      case (state)
        IDLE: begin
          if (start_write || start_read) begin
            state <= CHECK;
            busy <= 1'b1;
            error <= ERROR_NONE;
            writing <= start_write;
          end
        end
        CHECK: begin
          if (table_select > 32'(TABLE_GLOBAL)) begin
            error <= ERROR_TABLE;
            busy  <= 1'b0;
            state <= IDLE;
          end else if (!index_in_range) begin
            error <= ERROR_INDEX;
            busy  <= 1'b0;
            state <= IDLE;
          end else if (tick_start) begin
            state <= TICK_WAIT;
          end else begin
            state <= writing ? HOLD_WAIT : FETCH;
          end
        end
        TICK_WAIT: begin
          if (tick_done) begin
            if (tick_consistent) begin
              state <= HOLD_WAIT;
            end else begin
              error <= ERROR_TICK;
              busy  <= 1'b0;
              state <= IDLE;
            end
          end
        end
        HOLD_WAIT: begin
          if (!hold && !commit) begin
            tag_low <= {1'b0, committed[HALF_W-1:0]} + (HALF_W + 1)'(1);
            state   <= TAG_HIGH;
          end
        end
        TAG_HIGH: begin
          tag_high <= committed[EPOCH_W-1:HALF_W] + HALF_W'(tag_low[HALF_W]);
          state <= commit ? HOLD_WAIT : FETCH;
        end
        FETCH: begin
          if (writing && commit) state <= HOLD_WAIT;
          else if (access_grant[target_table]) begin
            state <= TABLES_AHEAD[target_table] ? ARRIVE : LATCH;
          end
        end
        ARRIVE: begin
          state <= (writing && commit) ? HOLD_WAIT : LATCH;
        end
        LATCH: begin
          state <= (writing && commit) ? HOLD_WAIT : DECIDE;
        end
        DECIDE: begin
          if (!writing) begin
            busy  <= 1'b0;
            state <= IDLE;
          end else begin
            target_version <= current_select[0];
            state <= commit ? HOLD_WAIT : STORE;
          end
        end
        STORE: begin
          if (commit) begin
            state <= HOLD_WAIT;
          end else if (access_grant[target_table]) begin
            busy  <= 1'b0;
            state <= IDLE;
          end
        end
        default: state <= IDLE;
      endcase
    end
  end

  // Staged reads return the version of the committed epoch
  assign result_valid = state == DECIDE && !writing;
  assign result = current_select[1] ? fetched_data[1] : fetched_data[0];

  // Table access; a commit in the same cycle cancels a write
  always_comb begin
    access_request = '0;
    if ((state == FETCH && !(writing && commit)) || (state == STORE && !commit)) begin
      access_request[target_table] = 1'b1;
    end
  end

  assign access_write = state == STORE;
  assign access_version = target_version;
  assign access_tag = {tag_high, tag_low[HALF_W-1:0]};
endmodule
