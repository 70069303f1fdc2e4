// Instrument table

module szp_lookup_instr
  import szp_pkg::*;
  import szp_lookup_pkg::*;
#(
    parameter int unsigned NUM_INSTRUMENTS = 32768,
    parameter int unsigned INIT_W = 16,
    localparam int unsigned KEY_W = INSTRUMENT_ID_W,
    localparam int unsigned VALUE_W = INSTRUMENT_INDEX_W
) (
    input logic clk,
    input logic rst,

    // Initialization sweep
    input logic init_valid,
    input logic [INIT_W-1:0] init_index,
    input logic init_busy,

    // Order lane at S, and the next slot's key a cycle ahead
    input logic look_valid,
    input logic [KEY_W-1:0] look_key,
    input logic ahead_valid,
    input logic [KEY_W-1:0] ahead_key,

    // Lookup result at S+3, and its value a cycle ahead
    output logic result_hit,
    output logic [VALUE_W-1:0] result_value,
    output logic [VALUE_W-1:0] result_value_ahead,

    // Commands
    input logic req_valid,
    output logic req_ready,
    input logic [1:0] req_op,
    input logic [KEY_W-1:0] req_id,
    input logic [VALUE_W-1:0] req_index,
    output logic resp_valid,
    output logic [2:0] resp_status,
    output logic [VALUE_W-1:0] resp_index,
    output logic command_waiting
);

  localparam int unsigned ROWS = (NUM_INSTRUMENTS / BUCKET_SLOTS > 2)
      ? NUM_INSTRUMENTS / BUCKET_SLOTS : 2;
  localparam int unsigned ROW_W = $clog2(ROWS);

  localparam logic [1:0] OP_INSERT = 2'd1;
  localparam logic [1:0] OP_DELETE = 2'd2;
  localparam logic [1:0] OP_FIND = 2'd3;
  localparam logic [2:0] STATUS_SUCCESS = 3'd0;
  localparam logic [2:0] STATUS_DUPLICATE = 3'd1;
  localparam logic [2:0] STATUS_FULL = 3'd2;
  localparam logic [2:0] STATUS_NOT_FOUND = 3'd3;
  localparam logic [2:0] STATUS_BAD_INDEX = 3'd4;

  typedef enum logic [2:0] {
    CMD_IDLE,
    CMD_PAUSE,
    CMD_LOOKUP,
    CMD_WAIT,
    CMD_DECIDE,
    CMD_RESPOND
  } command_state_e;

  command_state_e state;
  logic [1:0] command_op;
  logic [KEY_W-1:0] command_id;
  logic [VALUE_W-1:0] command_index;
  logic [2:0] status;
  logic [VALUE_W-1:0] status_index;

  // Core
  logic lane_valid;
  logic core_result_valid;
  logic core_result_hit;
  logic unused_result_expected;
  logic [VALUE_W-1:0] core_result_value;
  track_t core_result_track;
  target_t [1:0] insert_target;
  logic [1:0][KEY_W-1:0] insert_key;
  logic [1:0][VALUE_W-1:0] insert_value;
  target_t remove_target;
  table_events_t unused_events;
  logic [STASH_DEPTH-1:0] stash_valid;
  logic chain_idle;
  logic [STASH_DEPTH-1:0][VALUE_W-1:0] unused_stash_value;
  logic [STASH_DEPTH-1:0][KEY_W-1:0] unused_stash_keys;
  logic [VALUE_W-1:0] unused_move_value;
  logic [3:0] unused_parked;
  logic unused_chain_read;
  logic [SIDX_W-1:0] unused_chain_read_sidx;
  logic [2:1] stage_order;

  // Share the read port with commands when no order looks up
  logic command_granted;

  assign lane_valid = look_valid || (state == CMD_LOOKUP && command_granted);

  move_event_t unused_move_next;
  logic [STASH_DEPTH-1:0] unused_stash_valid_next;
  logic [3:0] unused_parked_next;

  szp_cuckoo_core #(
      .KEY_W(KEY_W),
      .VALUE_W(VALUE_W),
      .ROWS(ROWS),
      .LANES(1),
      .RESERVED(1),
      .BUSY(1)
  ) u_core (
      .clk              (clk),
      .rst              (rst),
      .init_valid       (init_valid && 32'(init_index) < ROWS),
      .init_row         (init_index[ROW_W-1:0]),
      .lane_valid       (lane_valid),
      .lane_key         (look_key),
      .lane_take_other  (!look_valid),
      .lane_other_key   (command_id),
      .lane_expect      ('0),
      .ahead_valid      (ahead_valid),
      .ahead_key        (ahead_key),
      .ahead_other      (state == CMD_LOOKUP),
      .ahead_other_key  (command_id),
      .other_granted    (command_granted),
      .result_valid     (core_result_valid),
      .result_hit       (core_result_hit),
      .result_expected  (unused_result_expected),
      .result_value     (core_result_value),
      .result_track     (core_result_track),
      .insert_target    (insert_target),
      .insert_key       (insert_key),
      .insert_value     (insert_value),
      .remove_target    (remove_target),
      .reserve          ('0),
      .busy_valid       (1'b0),
      .busy_rows        ('0),
      .port_next        ('0),
      .chain_enable     (state == CMD_IDLE || state == CMD_RESPOND),
      .chain_start_allow(1'b1),
      .chain_block      (1'b0),
      .events           (unused_events),
      .stash_valid      (stash_valid),
      .stash_value      (unused_stash_value),
      .stash_keys       (unused_stash_keys),
      .chain_idle       (chain_idle),
      .chain_read       (unused_chain_read),
      .chain_read_sidx  (unused_chain_read_sidx),
      .move_value       (unused_move_value),
      .parked           (unused_parked),
      .move_next        (unused_move_next),
      .stash_valid_next (unused_stash_valid_next),
      .parked_next      (unused_parked_next)
  );

  assign result_value_ahead = core_result_value;

  // Return order lookups at S+3
  always_ff @(posedge clk) begin
    if (rst) begin
      stage_order <= '0;
      result_hit  <= 1'b0;
    end else begin
      stage_order <= {stage_order[1], look_valid};
      result_hit  <= core_result_valid && stage_order[2] && core_result_hit;
    end
    result_value <= core_result_value;
  end

  // Decide a command from its lookup
  logic [SLOTS-1:0] free;
  logic [STASH_DEPTH-1:0] stash_free;
  logic [2:0] decide_status;

  always_comb begin
    insert_target = '0;
    insert_key = '0;
    insert_value = '0;
    remove_target = '0;
    free = ~core_result_track.occ;
    stash_free = ~stash_valid;
    decide_status = STATUS_NOT_FOUND;

    if (state == CMD_DECIDE) begin
      case (command_op)
        OP_INSERT: begin
          insert_key[0]   = command_id;
          insert_value[0] = command_index;
          if (core_result_hit) begin
            decide_status = STATUS_DUPLICATE;
          end else if (|free) begin
            decide_status = STATUS_SUCCESS;
            insert_target[0].valid = 1'b1;
            for (int slot = SLOTS - 1; slot >= 0; slot--) begin
              if (free[slot]) begin
                insert_target[0].way = slot[2];
                insert_target[0].pos = slot[1:0];
                insert_target[0].row = core_result_track.rows[slot[2]];
              end
            end
          end else if (|stash_free) begin
            decide_status = STATUS_SUCCESS;
            insert_target[0].valid = 1'b1;
            insert_target[0].stash = 1'b1;
            for (int sidx = STASH_DEPTH - 1; sidx >= 0; sidx--) begin
              if (stash_free[sidx]) insert_target[0].sidx = SIDX_W'(sidx);
            end
          end else begin
            decide_status = STATUS_FULL;
          end
        end
        OP_DELETE: begin
          if (core_result_hit && core_result_track.loc.kind != LOC_NONE) begin
            decide_status = STATUS_SUCCESS;
            remove_target.valid = 1'b1;
            remove_target.stash = core_result_track.loc.kind == LOC_STASH;
            remove_target.way = core_result_track.loc.way;
            remove_target.pos = core_result_track.loc.pos;
            remove_target.row = core_result_track.rows[core_result_track.loc.way];
            remove_target.sidx = core_result_track.loc.sidx;
          end
        end
        default: begin
          if (core_result_hit) decide_status = STATUS_SUCCESS;
        end
      endcase
    end
  end

  // Step the command engine
  always_ff @(posedge clk) begin
    if (rst) begin
      state <= CMD_IDLE;
    end else begin
      case (state)
        CMD_IDLE: begin
          if (req_valid && req_ready) begin
            command_op <= req_op;
            command_id <= req_id;
            command_index <= req_index;
            status_index <= '0;
            if (req_op == OP_INSERT && 32'(req_index) >= NUM_INSTRUMENTS) begin
              status <= STATUS_BAD_INDEX;
              state  <= CMD_RESPOND;
            end else if (req_op != OP_INSERT && req_op != OP_DELETE && req_op != OP_FIND) begin
              status <= STATUS_NOT_FOUND;
              state  <= CMD_RESPOND;
            end else begin
              state <= CMD_PAUSE;
            end
          end
        end
        CMD_PAUSE: if (chain_idle) state <= CMD_LOOKUP;
        CMD_LOOKUP: if (command_granted && !look_valid) state <= CMD_WAIT;
        CMD_WAIT: state <= CMD_DECIDE;
        CMD_DECIDE: begin
          status <= decide_status;
          status_index <= core_result_hit ? core_result_value : '0;
          state <= CMD_RESPOND;
        end
        default: state <= CMD_IDLE;
      endcase
    end
  end

  assign req_ready   = state == CMD_IDLE && !init_busy;
  assign resp_valid  = state == CMD_RESPOND;
  assign resp_status = status;
  assign resp_index  = status_index;

  // Report a command that has not yet taken its port
  assign command_waiting = state == CMD_PAUSE || state == CMD_LOOKUP;

endmodule
