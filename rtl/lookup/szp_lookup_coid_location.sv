// Client order ID location table

module szp_lookup_coid_location
  import szp_pkg::*;
#(
    parameter int unsigned NUM_HANDLES = 65536,
    parameter int unsigned ROW_W = 14,
    localparam int unsigned HANDLE_INDEX_W = $clog2(NUM_HANDLES)
) (
    input logic clk,
    input logic rst,

    // Initialization sweep
    input logic init_valid,
    input logic [HANDLE_INDEX_W-1:0] init_index,

    // Insert at L+2
    input logic insert_valid,
    input logic [HANDLE_INDEX_W-1:0] insert_index,
    input logic [GEN_W-1:0] insert_generation,
    input logic insert_way,
    input logic [ROW_W-1:0] insert_row,
    input logic [1:0] insert_pos,

    // Chain reads and moves
    input logic chain_read,
    input logic [HANDLE_INDEX_W-1:0] chain_index,
    input logic [GEN_W-1:0] chain_generation,
    input logic move_valid,
    input logic [HANDLE_INDEX_W-1:0] move_index,
    input logic [GEN_W-1:0] move_generation,
    input logic move_way,
    input logic [ROW_W-1:0] move_row,
    input logic [1:0] move_pos,
    output logic chain_start_allow,
    output logic chain_block,

    // Delete read at L+1 and matched at L+2
    input logic delete_request,
    input logic [HANDLE_INDEX_W-1:0] delete_index,
    input logic [HANDLE_INDEX_W-1:0] resolve_index,
    input logic [GEN_W-1:0] resolve_generation,
    output logic resolve_match,
    output logic resolve_way,
    output logic [ROW_W-1:0] resolve_row,
    output logic [1:0] resolve_pos,

    // Invalidation of an overwritten stale entry
    input logic queue_push,
    input logic [HANDLE_INDEX_W-1:0] queue_push_index,
    input logic [GEN_W-1:0] queue_push_generation
);

  localparam int unsigned QUEUE_DEPTH = 8;

  typedef struct packed {
    logic valid;
    logic [GEN_W-1:0] generation;
  } stamp_t;

  typedef struct packed {
    stamp_t stamp;
    logic way;
    logic [ROW_W-1:0] row;
    logic [1:0] pos;
  } location_t;

  // Location RAM
  logic location_read;
  logic [HANDLE_INDEX_W-1:0] location_read_index;
  location_t location_data;
  logic location_write;
  logic [HANDLE_INDEX_W-1:0] location_write_index;
  location_t location_write_data;
  logic location_last_valid;
  logic [HANDLE_INDEX_W-1:0] location_last_index;
  location_t location_last_data;

  // Chain location update waiting for a cycle without an insert
  logic chain_check;
  logic [HANDLE_INDEX_W-1:0] chain_check_index;
  logic [GEN_W-1:0] chain_check_generation;
  logic move_location_ok;
  logic move_update;
  location_t move_data;
  logic held_valid;
  logic held_drain;
  logic [HANDLE_INDEX_W-1:0] held_index;
  location_t held_data;

  // Invalidations of overwritten stale entries
  logic [QUEUE_DEPTH-1:0] queue_valid;
  logic [QUEUE_DEPTH-1:0][HANDLE_INDEX_W-1:0] queue_index;
  logic [QUEUE_DEPTH-1:0][GEN_W-1:0] queue_generation;
  logic queue_read;
  logic queue_check;
  logic queue_pop;
  logic [$clog2(QUEUE_DEPTH)-1:0] queue_head;
  logic [$clog2(QUEUE_DEPTH)-1:0] queue_check_slot;
  stamp_t queue_stamp;

  szp_ram_1r1w #(
      .DEPTH(NUM_HANDLES),
      .WIDTH($bits(location_t))
  ) u_location (
      .clk    (clk),
      .rst    (rst),
      .rd_en  (location_read),
      .rd_addr(location_read_index),
      .rd_data(location_data),
      .wr_en  (location_write),
      .wr_addr(location_write_index),
      .wr_data(location_write_data)
  );

  // Entry as it stands, from the RAM, the write of the last cycle and the held update
  function automatic location_t current(input logic [HANDLE_INDEX_W-1:0] index);
    current = location_data;
    if (location_last_valid && location_last_index == index) current = location_last_data;
    if (held_valid && held_index == index) current = held_data;
  endfunction

  // Share the read port with queued invalidations
  always_comb begin
    queue_head = '0;
    for (int slot = QUEUE_DEPTH - 1; slot >= 0; slot--) begin
      if (queue_valid[slot]) queue_head = ($clog2(QUEUE_DEPTH))'(slot);
    end
    queue_read = !delete_request && !queue_check && (|queue_valid);
    chain_start_allow = !delete_request && !queue_check && !(|queue_valid);
    location_read = delete_request || queue_read || chain_read;
    location_read_index = queue_index[queue_head];
    if (delete_request) location_read_index = delete_index;
    if (chain_read) location_read_index = chain_index;
  end

  always_ff @(posedge clk) begin
    if (rst) location_last_valid <= 1'b0;
    else location_last_valid <= location_write;
    location_last_index <= location_write_index;
    location_last_data  <= location_write_data;
  end

  // A chain move keeps the location only for the latest generation of its handle
  always_ff @(posedge clk) begin
    if (rst) begin
      chain_check <= 1'b0;
      move_location_ok <= 1'b0;
    end else begin
      stamp_t now;
      chain_check <= chain_read;
      now = current(chain_check_index).stamp;
      if (location_write && location_write_index == chain_check_index) begin
        now = location_write_data.stamp;
      end
      move_location_ok <= chain_check && now.valid && now.generation == chain_check_generation;
    end
    chain_check_index <= chain_index;
    chain_check_generation <= chain_generation;
  end

  // Match a delete, and drop an entry whose invalidation is still queued
  always_comb begin
    location_t found;
    found = current(resolve_index);
    for (int unsigned slot = 0; slot < QUEUE_DEPTH; slot++) begin
      if (queue_valid[slot] && queue_index[slot] == resolve_index
          && queue_generation[slot] == resolve_generation) begin
        found.stamp.valid = 1'b0;
      end
    end
    resolve_match = found.stamp.valid && found.stamp.generation == resolve_generation;
    resolve_way   = found.way;
    resolve_row   = found.row;
    resolve_pos   = found.pos;
  end

  // Write the table
  always_comb begin
    move_update = move_valid && move_location_ok;
    move_data = '{
        stamp: '{valid: 1'b1, generation: move_generation},
        way: move_way,
        row: move_row,
        pos: move_pos
    };
    queue_stamp = current(queue_index[queue_check_slot]).stamp;
    location_write = 1'b0;
    location_write_index = '0;
    location_write_data = '0;
    queue_pop = 1'b0;
    held_drain = 1'b0;

    if (init_valid) begin
      location_write = 1'b1;
      location_write_index = init_index;
    end else if (insert_valid) begin
      // Record the generation of every insert, also into the stash, so a late delete is ignored
      location_write = 1'b1;
      location_write_index = insert_index;
      location_write_data = '{
          stamp: '{valid: 1'b1, generation: insert_generation},
          way: insert_way,
          row: insert_row,
          pos: insert_pos
      };
    end else if (held_valid) begin
      location_write = 1'b1;
      location_write_index = held_index;
      location_write_data = held_data;
      held_drain = 1'b1;
    end else if (move_update) begin
      location_write = 1'b1;
      location_write_index = move_index;
      location_write_data = move_data;
    end else if (queue_check) begin
      // Invalidate only the generation that was queued
      queue_pop = 1'b1;
      if (queue_stamp.valid && queue_stamp.generation == queue_generation[queue_check_slot]) begin
        location_write = 1'b1;
        location_write_index = queue_index[queue_check_slot];
      end
    end
  end

  // Hold a chain update that meets an insert. An insert of the same handle is newer, so it
  // drops the held update.
  always_ff @(posedge clk) begin
    if (rst || init_valid) begin
      held_valid <= 1'b0;
    end else if (move_update && insert_valid) begin
      held_valid <= insert_index != move_index;
    end else if (held_drain || (insert_valid && insert_index == held_index)) begin
      held_valid <= 1'b0;
    end
    if (move_update) begin
      held_index <= move_index;
      held_data  <= move_data;
    end
  end

  // Keep the chain still while its last update is held or invalidations wait
  assign chain_block = (held_valid && !held_drain) || (|queue_valid);

  // Queue invalidations
  always_ff @(posedge clk) begin
    if (rst) begin
      queue_valid <= '0;
      queue_check <= 1'b0;
    end else begin
      logic [QUEUE_DEPTH-1:0] next_valid;
      logic placed;
      next_valid = queue_valid;
      if (queue_pop) next_valid[queue_check_slot] = 1'b0;
      queue_check <= queue_read;
      if (queue_read) queue_check_slot <= queue_head;
      placed = 1'b0;
      for (int unsigned slot = 0; slot < QUEUE_DEPTH; slot++) begin
        if (queue_push && !placed && !next_valid[slot]
            && !(queue_check && 32'(queue_check_slot) == slot)) begin
          next_valid[slot] = 1'b1;
          queue_index[slot] <= queue_push_index;
          queue_generation[slot] <= queue_push_generation;
          placed = 1'b1;
        end
      end
      queue_valid <= next_valid;
    end
  end

endmodule
