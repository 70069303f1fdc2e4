// Cuckoo slot RAM writes

module szp_cuckoo_writes
  import szp_lookup_pkg::*;
#(
    parameter int unsigned KEY_W = 32,
    parameter int unsigned VALUE_W = 16,
    parameter int unsigned ROWS = 8192,
    parameter int unsigned CAM_DEPTH = 4,
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned ENTRY_W = 1 + KEY_W + VALUE_W
) (
    input logic clk,
    input logic rst,

    // Initialization sweep
    input logic init_valid,
    input logic [ROW_W-1:0] init_row,

    // Writers of this cycle
    input target_t [1:0] insert_target,
    input logic [1:0][KEY_W-1:0] insert_key,
    input logic [1:0][VALUE_W-1:0] insert_value,
    input logic move_valid,
    input logic move_way,
    input logic [1:0] move_pos,
    input logic [ROW_W-1:0] move_row,
    input logic [KEY_W-1:0] move_key,
    input logic [VALUE_W-1:0] move_data,
    input write_event_t remove_event,

    // Slot RAM write ports
    output logic [SLOTS-1:0] write_enable,
    output logic [SLOTS-1:0][ROW_W-1:0] write_row,
    output logic [SLOTS-1:0][ENTRY_W-1:0] write_data,

    // Removals waiting for a free write port
    output logic [CAM_DEPTH-1:0] cam_valid,
    output logic [CAM_DEPTH-1:0] cam_valid_next,
    output logic [CAM_DEPTH-1:0] cam_way,
    output logic [CAM_DEPTH-1:0][1:0] cam_pos,
    output logic [CAM_DEPTH-1:0][ROW_W-1:0] cam_row
);

  typedef struct packed {
    logic valid;
    logic [KEY_W-1:0] key;
    logic [VALUE_W-1:0] value;
  } entry_t;

  function automatic row_t widen(input logic [ROW_W-1:0] row);
    widen = row_t'(row);
  endfunction

  // Arbitrate the write ports
  logic [SLOTS-1:0] port_used;
  logic remove_now;
  logic [CAM_DEPTH-1:0] cam_superseded;
  logic [CAM_DEPTH-1:0] cam_drain;
  logic cam_add;
  logic [$clog2(CAM_DEPTH)-1:0] cam_free;
  logic cam_free_found;

  always_comb begin
    // Find the writer of each port
    logic [1:0][SLOTS-1:0] insert_hit;
    logic [SLOTS-1:0] move_hit;
    logic [SLOTS-1:0] remove_hit;
    logic [SLOTS-1:0] drain_used;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned port = 0; port < 2; port++) begin
        insert_hit[port][slot] = insert_target[port].valid && !insert_target[port].stash &&
            slot_of(insert_target[port].way, insert_target[port].pos) == slot;
      end
      move_hit[slot]   = move_valid && slot_of(move_way, move_pos) == slot;
      remove_hit[slot] = remove_event.valid && slot_of(remove_event.way, remove_event.pos) == slot;
      port_used[slot]  = insert_hit[0][slot] || insert_hit[1][slot] || move_hit[slot];
    end

    // Clear a removed row now when its port is free
    remove_now = |(remove_hit & ~port_used);
    cam_add = remove_event.valid && !remove_now;
    drain_used = port_used | remove_hit;

    // Drop parked removals that a write overtook
    for (int unsigned index = 0; index < CAM_DEPTH; index++) begin
      cam_superseded[index] = 1'b0;
      for (int unsigned port = 0; port < 2; port++) begin
        if (target_hits(
                insert_target[port], cam_way[index], cam_pos[index], widen(cam_row[index])
            )) begin
          cam_superseded[index] = 1'b1;
        end
      end
      if (move_valid && move_way == cam_way[index] && move_pos == cam_pos[index]
          && move_row == cam_row[index]) begin
        cam_superseded[index] = 1'b1;
      end
      cam_superseded[index] = cam_superseded[index] && cam_valid[index];
    end

    // Drain one parked removal per idle RAM, the first of its RAM in queue order. A superseded
    // removal needs no test here, because the write that overtakes it holds its RAM. Both
    // choices keep the row compare and the queue order off the write address.
    for (int unsigned index = 0; index < CAM_DEPTH; index++) begin
      logic behind;
      behind = 1'b0;
      for (int unsigned other = 0; other < index; other++) begin
        if (cam_valid[other] && cam_way[other] == cam_way[index]
            && cam_pos[other] == cam_pos[index]) begin
          behind = 1'b1;
        end
      end
      cam_drain[index] = !init_valid && cam_valid[index] && !behind
          && !drain_used[slot_of(cam_way[index], cam_pos[index])];
    end

    // Select the write of each port
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      write_enable[slot] = 1'b0;
      write_row[slot] = '0;
      write_data[slot] = '0;
      for (int unsigned index = 0; index < CAM_DEPTH; index++) begin
        if (cam_drain[index] && slot_of(cam_way[index], cam_pos[index]) == slot) begin
          write_enable[slot] = 1'b1;
          write_row[slot] = cam_row[index];
        end
      end
      if (remove_hit[slot] && !port_used[slot]) begin
        write_enable[slot] = 1'b1;
        write_row[slot] = remove_event.row[ROW_W-1:0];
      end
      if (move_hit[slot]) begin
        write_enable[slot] = 1'b1;
        write_row[slot] = move_row;
        write_data[slot] = entry_t'{valid: 1'b1, key: move_key, value: move_data};
      end
      for (int port = 1; port >= 0; port--) begin
        if (insert_hit[port][slot]) begin
          write_enable[slot] = 1'b1;
          write_row[slot] = insert_target[port].row[ROW_W-1:0];
          write_data[slot] = entry_t'{
              valid: 1'b1,
              key: insert_key[port],
              value: insert_value[port]
          };
        end
      end
      if (init_valid) begin
        write_enable[slot] = 1'b1;
        write_row[slot] = init_row;
        write_data[slot] = '0;
      end
    end

    cam_free = '0;
    cam_free_found = 1'b0;
    for (int index = CAM_DEPTH - 1; index >= 0; index--) begin
      if (!cam_valid[index]) begin
        cam_free = ($clog2(CAM_DEPTH))'(index);
        cam_free_found = 1'b1;
      end
    end
  end

  // Update parked removals
  always_comb begin
    cam_valid_next = cam_valid & ~cam_superseded & ~cam_drain;
    if (cam_add && cam_free_found) cam_valid_next[cam_free] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      cam_valid <= '0;
    end else begin
      cam_valid <= cam_valid_next;
      if (cam_add && cam_free_found) begin
        cam_way[cam_free]   <= remove_event.way;
        cam_pos[cam_free]   <= remove_event.pos;
        cam_row[cam_free]   <= remove_event.row[ROW_W-1:0];
      end
    end
  end

endmodule
