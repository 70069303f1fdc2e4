// Client order ID table checks

module szp_lookup_coid_chk
  import szp_lookup_pkg::*;
#(
    parameter int unsigned KEY_W = 66,
    parameter int unsigned VALUE_W = 24,
    parameter int unsigned ROWS = 16384,
    parameter int unsigned CAM_DEPTH = 4,
    parameter int unsigned DEADLINE = 128,
    parameter int unsigned LOAD_W = 4,
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned ENTRY_W = 1 + KEY_W + VALUE_W
) (
    input logic clk,
    input logic rst,
    input logic accept,
    input logic ledger_valid,
    input logic ledger_new,
    input logic ledger_plan,

    // Deletes as issued and as applied
    input logic delete_valid,
    input logic [KEY_W-1:0] delete_key,
    input logic [VALUE_W-1:0] delete_value,
    input logic location_remove,
    input logic retry_remove,
    input logic retry_push,
    input logic retry_room,
    input logic [KEY_W-1:0] remove_key,
    input logic [VALUE_W-1:0] remove_value,

    // Table state of the core
    input logic init_valid,
    input target_t insert_target,
    input logic [KEY_W-1:0] insert_key,
    input logic [VALUE_W-1:0] insert_value,
    input move_event_t move_event,
    input write_event_t remove_event,
    input stash_event_t stash_remove_event,
    input logic [SLOTS-1:0] write_enable,
    input logic [SLOTS-1:0][ROW_W-1:0] write_row,
    input logic [SLOTS-1:0][ENTRY_W-1:0] write_data,
    input logic [STASH_DEPTH-1:0] stash_used,
    input logic [STASH_DEPTH-1:0][KEY_W-1:0] stash_key,
    input logic [STASH_DEPTH-1:0][VALUE_W-1:0] stash_data,
    input logic [CAM_DEPTH-1:0] cam_valid,
    input logic [CAM_DEPTH-1:0] cam_way,
    input logic [CAM_DEPTH-1:0][1:0] cam_pos,
    input logic [CAM_DEPTH-1:0][ROW_W-1:0] cam_row,

    // Removal budget and parking
    input logic [LOAD_W-1:0] write_load,
    input logic cam_add,
    input logic cam_free_found
);

  typedef struct packed {
    logic valid;
    logic [KEY_W-1:0] key;
    logic [VALUE_W-1:0] value;
  } entry_t;

  entry_t shadow[SLOTS][ROWS];
  entry_t expected_removal;
  logic swept;
  entry_t inserted;
  target_t inserted_target;
  entry_t delete_ring[DEADLINE];
  int unsigned delete_cycle;

  assign expected_removal = '{valid: 1'b1, key: remove_key, value: remove_value};

  // Shadow of the slot RAMs
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (write_enable[slot]) shadow[slot][write_row[slot]] <= write_data[slot];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) swept <= 1'b0;
    else if (init_valid) swept <= 1'b1;
  end

  // Entry that this cycle's removal takes out, seen through this cycle's chain move
  function automatic entry_t removed_entry();
    removed_entry = '0;
    if (remove_event.valid) begin
      if (move_event.valid && move_event.way == remove_event.way
          && move_event.pos == remove_event.pos && move_event.row == remove_event.row) begin
        removed_entry = '{
            valid: stash_used[move_event.sidx],
            key: stash_key[move_event.sidx],
            value: stash_data[move_event.sidx]
        };
      end else begin
        removed_entry =
            shadow[slot_of(remove_event.way, remove_event.pos)][remove_event.row[ROW_W-1:0]];
      end
    end else if (stash_remove_event.valid) begin
      if (move_event.valid && move_event.swap && move_event.sidx == stash_remove_event.sidx) begin
        removed_entry = shadow[slot_of(move_event.way, move_event.pos)][move_event.row[ROW_W-1:0]];
      end else begin
        removed_entry = '{
            valid: stash_used[stash_remove_event.sidx],
            key: stash_key[stash_remove_event.sidx],
            value: stash_data[stash_remove_event.sidx]
        };
      end
    end
  endfunction

  // Parked removals of the core
  function automatic logic cam_holds(input int unsigned slot,
                                     input logic [WAYS-1:0][ROW_W-1:0] rows);
    cam_holds = 1'b0;
    for (int unsigned index = 0; index < CAM_DEPTH; index++) begin
      if (cam_valid[index] && slot_of(
              cam_way[index], cam_pos[index]
          ) == slot && cam_row[index] == rows[cam_way[index]]) begin
        cam_holds = 1'b1;
      end
    end
  endfunction

  // Whether the table holds a key with a value, outside parked removals
  function automatic logic present(input entry_t wanted);
    logic [WAYS-1:0][ROW_W-1:0] rows;
    rows[0] = ROW_W'(hash_way0(HASH_KEY_W'(wanted.key)));
    rows[1] = ROW_W'(hash_way1(HASH_KEY_W'(wanted.key)));
    present = 1'b0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (shadow[slot][rows[slot/BUCKET_SLOTS]] == wanted && !cam_holds(slot, rows)) begin
        present = 1'b1;
      end
    end
    for (int unsigned sidx = 0; sidx < STASH_DEPTH; sidx++) begin
      if (stash_used[sidx] && stash_key[sidx] == wanted.key && stash_data[sidx] == wanted.value)
      begin
        present = 1'b1;
      end
    end
  endfunction


  // Remember each insert for one cycle
  always_ff @(posedge clk) begin
    if (rst || init_valid) begin
      inserted_target <= '0;
    end else begin
      inserted_target <= insert_target;
      inserted <= '{valid: 1'b1, key: insert_key, value: insert_value};
    end
  end

  function automatic logic insert_landed();
    if (inserted_target.stash) begin
      insert_landed = stash_used[inserted_target.sidx]
          && stash_key[inserted_target.sidx] == inserted.key
          && stash_data[inserted_target.sidx] == inserted.value;
    end else begin
      insert_landed = shadow[slot_of(inserted_target.way, inserted_target.pos)][
          inserted_target.row[ROW_W-1:0]] == inserted;
    end
  endfunction

  // Keep each delete for a fixed time, then look for its entry
  always_ff @(posedge clk) begin
    if (rst) begin
      delete_cycle <= 0;
      for (int unsigned index = 0; index < DEADLINE; index++) delete_ring[index].valid <= 1'b0;
    end else begin
      delete_cycle <= (delete_cycle + 1) % DEADLINE;
      delete_ring[delete_cycle] <= '{valid: delete_valid, key: delete_key, value: delete_value};
    end
  end

  function automatic logic delete_done();
    delete_done = !delete_ring[delete_cycle].valid || !present(delete_ring[delete_cycle]);
  endfunction

  // An accepted new order always has a place planned
  assert property (@(posedge clk) disable iff (rst)
      accept && ledger_valid && ledger_new |-> ledger_plan)
  else $error("szp_lookup_coid: accepted order without a planned position");

  // Retries by key never overflow and never meet a location removal
  assert property (@(posedge clk) disable iff (rst) retry_push |-> retry_room)
  else $error("szp_lookup_coid: retry queue overflow");
  assert property (@(posedge clk) disable iff (rst) !(location_remove && retry_remove));

  // The removals that can still park never exceed the queue, so a parked removal always has room
  assert property (@(posedge clk) disable iff (rst) 32'(write_load) <= CAM_DEPTH)
  else $error("szp_lookup_coid: removal budget of %0d exceeds the queue", write_load);
  assert property (@(posedge clk) disable iff (rst) cam_add |-> cam_free_found)
  else $error("szp_lookup_coid: parked removal queue overflow");

  // A delete removes only the entry of its own key, handle and generation
  assert property (@(posedge clk) disable iff (rst || !swept || init_valid)
      remove_event.valid || stash_remove_event.valid
      |-> removed_entry() == expected_removal
  )
  else $error("szp_lookup_coid: a delete removed another key or generation");

  // No insert is lost
  assert property (@(posedge clk) disable iff (rst || !swept || init_valid)
      inserted_target.valid |-> insert_landed())
  else $error("szp_lookup_coid: an insert did not land");

  // No delete is lost
  assert property (@(posedge clk) disable iff (rst || !swept || init_valid) delete_done())
  else $error("szp_lookup_coid: a delete left its entry in the table");

endmodule

bind szp_lookup_coid szp_lookup_coid_chk #(
    .KEY_W(KEY_W),
    .VALUE_W(VALUE_W),
    .ROWS(ROWS),
    .CAM_DEPTH(PARK_DEPTH),
    .LOAD_W(LOAD_W)
) u_lookup_coid_chk (
    .clk               (clk),
    .rst               (rst),
    .accept            (accept),
    .ledger_valid      (stage_valid[STAGE_LEDGER]),
    .ledger_new        (stage_new[STAGE_LEDGER]),
    .ledger_plan       (stage_plan[STAGE_LEDGER].valid),
    .delete_valid      (delete_valid),
    .delete_key        (delete_key),
    .delete_value      (delete_value),
    .location_remove   (location_apply),
    .retry_remove      (retry_remove),
    .retry_push        (retry_push),
    .retry_room        (retry_room),
    .remove_key        (location_apply ? location_pending_entry.key : retry_stage[2].key),
    .remove_value      (location_apply ? location_pending_entry.value : retry_stage[2].value),
    .init_valid        (u_core.init_valid),
    .insert_target     (insert_target[0]),
    .insert_key        (insert_key[0]),
    .insert_value      (insert_value[0]),
    .move_event        (events.move),
    .remove_event      (events.remove),
    .stash_remove_event(events.stash_remove),
    .write_enable      (u_core.write_enable),
    .write_row         (u_core.write_row),
    .write_data        (u_core.write_data),
    .stash_used        (u_core.stash_used),
    .stash_key         (u_core.stash_key),
    .stash_data        (u_core.stash_data),
    .cam_valid         (u_core.cam_valid),
    .cam_way           (u_core.cam_way),
    .cam_pos           (u_core.cam_pos),
    .cam_row           (u_core.cam_row),
    .write_load        (write_load),
    .cam_add           (u_core.u_writes.cam_add),
    .cam_free_found    (u_core.u_writes.cam_free_found)
);
