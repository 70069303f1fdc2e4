// Cuckoo table core checks

module szp_cuckoo_core_chk
  import szp_lookup_pkg::*;
#(
    parameter int unsigned KEY_W = 32,
    parameter int unsigned VALUE_W = 16,
    parameter int unsigned CAM_DEPTH = 4,
    parameter int unsigned ROWS = 8192,
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned ENTRY_W = 1 + KEY_W + VALUE_W
) (
    input logic clk,
    input logic rst,
    input logic init_valid,
    input target_t [1:0] insert_target,
    input logic [1:0][KEY_W-1:0] insert_key,
    input logic remove_valid,
    input logic remove_stash,
    input logic [SIDX_W-1:0] remove_sidx,
    input logic stash_remove_valid,
    input logic [SIDX_W-1:0] stash_remove_sidx,
    input logic [STASH_DEPTH-1:0] stash_used,
    input logic [STASH_DEPTH-1:0][KEY_W-1:0] stash_key,
    input logic move_valid,
    input logic move_way,
    input logic [1:0] move_pos,
    input logic [SIDX_W-1:0] move_sidx,
    input logic cam_add,
    input logic cam_free_found,
    input logic [CAM_DEPTH-1:0] cam_valid,
    input logic [CAM_DEPTH-1:0] cam_way,
    input logic [CAM_DEPTH-1:0][1:0] cam_pos,
    input logic [CAM_DEPTH-1:0][ROW_W-1:0] cam_row,
    input logic [SLOTS-1:0] write_enable,
    input logic [SLOTS-1:0][ROW_W-1:0] write_row,
    input logic [SLOTS-1:0][ENTRY_W-1:0] write_data
);

  typedef struct packed {
    logic valid;
    logic [KEY_W-1:0] key;
  } entry_t;

  // Shadow of the slot RAMs' keys, exact once the sweep has written every row
  entry_t shadow[SLOTS][ROWS];
  logic swept;
  logic [SLOTS+1:0] check_valid;
  logic [SLOTS+1:0][KEY_W-1:0] check_key;

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (write_enable[slot]) begin
        shadow[slot][write_row[slot]] <= write_data[slot][ENTRY_W-1-:1+KEY_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) swept <= 1'b0;
    else if (init_valid) swept <= 1'b1;
  end

  // Keys written in this cycle, checked against the table of the next
  always_ff @(posedge clk) begin
    if (rst || init_valid) begin
      check_valid <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        check_valid[slot] <= write_enable[slot] && write_data[slot][ENTRY_W-1];
        check_key[slot]   <= write_data[slot][VALUE_W+:KEY_W];
      end
      for (int unsigned port = 0; port < 2; port++) begin
        check_valid[SLOTS+port] <= insert_target[port].valid;
        check_key[SLOTS+port]   <= insert_key[port];
      end
    end
  end

  function automatic logic parked(input logic way, input logic [1:0] pos,
                                  input logic [ROW_W-1:0] row);
    parked = 1'b0;
    for (int unsigned index = 0; index < CAM_DEPTH; index++) begin
      if (cam_valid[index] && cam_way[index] == way && cam_pos[index] == pos
          && cam_row[index] == row) begin
        parked = 1'b1;
      end
    end
  endfunction

  // Copies of a key in its two buckets and the stash
  function automatic int unsigned copies(input logic [KEY_W-1:0] key);
    logic [WAYS-1:0][ROW_W-1:0] rows;
    rows[0] = ROW_W'(hash_way0(HASH_KEY_W'(key)));
    rows[1] = ROW_W'(hash_way1(HASH_KEY_W'(key)));
    copies  = 0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      entry_t held;
      held = shadow[slot][rows[slot/BUCKET_SLOTS]];
      if (held.valid && held.key == key && !parked(
              slot[2], slot[1:0], rows[slot/BUCKET_SLOTS]
          )) begin
        copies++;
      end
    end
    for (int unsigned sidx = 0; sidx < STASH_DEPTH; sidx++) begin
      if (stash_used[sidx] && stash_key[sidx] == key) copies++;
    end
  endfunction

  function automatic logic single_copies();
    single_copies = 1'b1;
    for (int unsigned index = 0; index < SLOTS + 2; index++) begin
      if (check_valid[index] && copies(check_key[index]) > 1) single_copies = 1'b0;
    end
  endfunction

  // A table holds every key at most once
  assert property (@(posedge clk) disable iff (rst || !swept || init_valid) single_copies())
  else $error("szp_cuckoo_core: a key is held twice");

  function automatic int unsigned writers(input int unsigned slot);
    writers = 0;
    for (int unsigned port = 0; port < 2; port++) begin
      if (insert_target[port].valid && !insert_target[port].stash && slot_of(
              insert_target[port].way, insert_target[port].pos
          ) == slot) begin
        writers++;
      end
    end
    if (move_valid && slot_of(move_way, move_pos) == slot) writers++;
  endfunction

  function automatic logic stash_unique();
    stash_unique = 1'b1;
    for (int unsigned first = 0; first < STASH_DEPTH; first++) begin
      for (int unsigned second = first + 1; second < STASH_DEPTH; second++) begin
        if (stash_used[first] && stash_used[second] && stash_key[first] == stash_key[second]) begin
          stash_unique = 1'b0;
        end
      end
    end
  endfunction

  // One committed write per RAM and cycle
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_port
    assert property (@(posedge clk) disable iff (rst) writers(slot) <= 1)
    else $error("szp_cuckoo_core: two writes to slot RAM %0d", slot);
  end

  // Inserts fill an empty stash entry or overwrite the same key
  for (genvar port = 0; port < 2; port++) begin : g_insert
    assert property (@(posedge clk) disable iff (rst)
        insert_target[port].valid && insert_target[port].stash
        |-> !stash_used[insert_target[port].sidx]
        || stash_key[insert_target[port].sidx] == insert_key[port]);
    assert property (@(posedge clk) disable iff (rst)
        insert_target[port].valid && !insert_target[port].stash
        |-> 32'(insert_target[port].row) < ROWS);
  end
  assert property (@(posedge clk) disable iff (rst)
      insert_target[0].valid && insert_target[1].valid
      |-> !target_same(
      insert_target[0], insert_target[1]
  ));

  // A key sits in the stash at most once
  assert property (@(posedge clk) disable iff (rst) stash_unique());

  // Moves and removals name used stash entries
  assert property (@(posedge clk) disable iff (rst) move_valid |-> stash_used[move_sidx]);
  assert property (@(posedge clk) disable iff (rst)
      stash_remove_valid |-> stash_used[stash_remove_sidx]);
  assert property (@(posedge clk) disable iff (rst)
      remove_valid && remove_stash |-> stash_used[remove_sidx]);

  // Parked removals never overflow
  assert property (@(posedge clk) disable iff (rst) cam_add |-> cam_free_found)
  else $error("szp_cuckoo_core: removal queue overflow");

  // Nothing but the sweep changes the table during the sweep
  assert property (@(posedge clk) disable iff (rst)
      init_valid |-> !insert_target[0].valid && !insert_target[1].valid && !remove_valid
      && !move_valid && cam_valid == '0);

endmodule

bind szp_cuckoo_core szp_cuckoo_core_chk #(
    .KEY_W(KEY_W),
    .VALUE_W(VALUE_W),
    .CAM_DEPTH(CAM_DEPTH),
    .ROWS(ROWS)
) u_cuckoo_core_chk (
    .clk               (clk),
    .rst               (rst),
    .init_valid        (init_valid),
    .insert_target     (insert_target),
    .insert_key        (insert_key),
    .remove_valid      (remove_target.valid),
    .remove_stash      (remove_target.stash),
    .remove_sidx       (remove_target.sidx),
    .stash_remove_valid(events.stash_remove.valid),
    .stash_remove_sidx (events.stash_remove.sidx),
    .stash_used        (stash_used),
    .stash_key         (stash_key),
    .move_valid        (move_valid),
    .move_way          (move_way),
    .move_pos          (move_pos),
    .move_sidx         (move_sidx),
    .cam_add           (u_writes.cam_add),
    .cam_free_found    (u_writes.cam_free_found),
    .cam_valid         (cam_valid),
    .cam_way           (cam_way),
    .cam_pos           (cam_pos),
    .cam_row           (cam_row),
    .write_enable      (write_enable),
    .write_row         (write_row),
    .write_data        (write_data)
);
