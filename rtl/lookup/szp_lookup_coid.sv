// Client order ID table

module szp_lookup_coid
  import szp_pkg::*;
  import szp_lookup_pkg::*;
#(
    parameter int unsigned NUM_HANDLES = 65536,
    localparam int unsigned HANDLE_INDEX_W = $clog2(NUM_HANDLES),
    localparam int unsigned KEY_W = SESSION_W + COID_W,
    localparam int unsigned VALUE_W = HANDLE_W + GEN_W
) (
    input logic clk,
    input logic rst,

    // Initialization sweep
    input logic init_valid,
    input logic [HANDLE_INDEX_W-1:0] init_index,

    // Order lane at S, and the next slot's key a cycle ahead
    input logic look_valid,
    input logic look_new,
    input logic [KEY_W-1:0] look_key,
    input logic ahead_valid,
    input logic [KEY_W-1:0] ahead_key,

    // Lookup result at S+3, and its handle a cycle ahead
    output logic result_hit,
    output logic [VALUE_W-1:0] result_value,
    output logic [HANDLE_W-1:0] result_handle_ahead,

    // Capacity verdict at S+9
    output reason_e [3:0] verdict,

    // Decision and new handle at L
    input logic accept,
    input logic [VALUE_W-1:0] accept_value,

    // Delete of a terminal order at L
    input logic delete_valid,
    input logic [VALUE_W-1:0] delete_value,
    input logic [KEY_W-1:0] delete_key
);

  localparam int unsigned ROWS = (NUM_HANDLES / BUCKET_SLOTS > 2) ? NUM_HANDLES / BUCKET_SLOTS : 2;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned LAST = STAGE_LEDGER + 2;
  localparam int unsigned PLAN = STAGE_VERDICT;
  localparam int unsigned RETRY_DEPTH = 4;
  localparam int unsigned RETRY_LAST = 4;
  localparam int unsigned PARK_DEPTH = 8;
  localparam int unsigned LOAD_W = $clog2(PARK_DEPTH + LAST - PLAN + 2);

  typedef struct packed {
    logic valid;
    logic [GEN_W-1:0] generation;
  } removed_t;

  typedef struct packed {
    logic [KEY_W-1:0]   key;
    logic [VALUE_W-1:0] value;
  } delete_t;

  // Pipeline records, indexed by stage
  logic [LAST:1] stage_valid;
  logic [LAST:1] stage_new;
  logic [LAST:1][KEY_W-1:0] stage_key;
  track_t [LAST:3] stage_track;
  logic [LAST:3][VALUE_W-1:0] stage_found;
  target_t [LAST:PLAN+1] stage_plan;
  logic [LAST:PLAN+1] stage_inplace;
  logic [LAST:STAGE_LEDGER+1][VALUE_W-1:0] stage_value;

  // Pending state sampled at S
  logic [2:1] pend_hit;
  logic [2:1][VALUE_W-1:0] pend_value;
  loc_t [2:1] pend_loc;
  logic [2:1][2:0] pend_delete_valid;
  delete_t [2:1][2:0] pend_delete;

  // Core
  logic core_result_valid;
  logic core_result_hit;
  logic core_result_expected;
  logic [VALUE_W-1:0] core_result_value;
  track_t core_result_track;
  target_t [1:0] insert_target;
  logic [1:0][KEY_W-1:0] insert_key;
  logic [1:0][VALUE_W-1:0] insert_value;
  target_t remove_target;
  target_t [3:0] reserve;
  logic busy_valid;
  row_t [WAYS-1:0] busy_rows;
  target_t [1:0] port_next;
  logic chain_block;
  logic chain_start_allow;
  logic chain_read;
  logic [SIDX_W-1:0] chain_read_sidx;
  table_events_t events;
  logic [STASH_DEPTH-1:0] stash_valid;
  logic [STASH_DEPTH-1:0][VALUE_W-1:0] stash_value;
  logic [STASH_DEPTH-1:0][KEY_W-1:0] stash_keys;
  logic lane_valid;
  logic unused_chain_idle;
  logic [VALUE_W-1:0] move_value;
  logic unused_move_value;
  logic [PARK_DEPTH-1:0] parked;

  // Slot RAM writes that may still park a removal
  logic location_block;
  logic [LOAD_W-1:0] write_load;
  logic place_room;
  logic move_room;

  // Delete pipeline
  logic delete_request;
  logic [VALUE_W-1:0] delete_request_value;
  logic [KEY_W-1:0] delete_request_key;
  logic delete_resolve;
  logic [VALUE_W-1:0] delete_resolve_value;
  logic [KEY_W-1:0] delete_resolve_key;
  logic location_remove;
  target_t location_target;

  // Location removal, written one cycle after its match
  logic location_pending;
  target_t location_pending_target;
  delete_t location_pending_entry;
  target_t location_next;
  logic location_overwritten;
  logic location_apply;

  // Generation last removed per handle
  removed_t removed_data;
  logic removed_write;
  logic [HANDLE_INDEX_W-1:0] removed_write_index;
  removed_t removed_write_data;
  logic removed_last_valid;
  logic [HANDLE_INDEX_W-1:0] removed_last_index;
  removed_t removed_last_data;

  // Deletes retried by key
  logic [RETRY_DEPTH-1:0] retry_valid;
  delete_t [RETRY_DEPTH-1:0] retry_entry;
  logic retry_push;
  logic retry_issue;
  logic [$clog2(RETRY_DEPTH)-1:0] retry_head;
  logic [$clog2(RETRY_DEPTH)-1:0] retry_pick;
  logic retry_ask;
  logic retry_granted;
  logic [RETRY_LAST:1] retry_stage_valid;
  delete_t [RETRY_LAST:1] retry_stage;
  logic [2:1] retry_overwritten;
  logic retry_remove;
  target_t retry_target;
  logic retry_room;
  logic [WAYS-1:0][ROW_W-1:0] delete_rows;

  // Location table
  logic resolve_match;
  logic resolve_way;
  logic [ROW_W-1:0] resolve_row;
  logic [1:0] resolve_pos;
  logic queue_push;
  logic [HANDLE_INDEX_W-1:0] queue_push_index;
  logic [GEN_W-1:0] queue_push_generation;

  move_event_t unused_move_next;
  logic [STASH_DEPTH-1:0] unused_stash_valid_next;
  logic [PARK_DEPTH-1:0] unused_parked_next;

  szp_cuckoo_core #(
      .KEY_W(KEY_W),
      .VALUE_W(VALUE_W),
      .ROWS(ROWS),
      .LANES(1),
      .RESERVED(4),
      .BUSY(1),
      .CAM_DEPTH(PARK_DEPTH)
  ) u_core (
      .clk              (clk),
      .rst              (rst),
      .init_valid       (init_valid && 32'(init_index) < ROWS),
      .init_row         (init_index[ROW_W-1:0]),
      .lane_valid       (lane_valid),
      .lane_key         (look_key),
      .lane_take_other  (!look_valid),
      .lane_other_key   (retry_entry[retry_head].key),
      .lane_expect      (retry_stage[1].value),
      .ahead_valid      (ahead_valid),
      .ahead_key        (ahead_key),
      .ahead_other      (retry_ask),
      .ahead_other_key  (retry_entry[retry_pick].key),
      .other_granted    (retry_granted),
      .result_valid     (core_result_valid),
      .result_hit       (core_result_hit),
      .result_expected  (core_result_expected),
      .result_value     (core_result_value),
      .result_track     (core_result_track),
      .insert_target    (insert_target),
      .insert_key       (insert_key),
      .insert_value     (insert_value),
      .remove_target    (remove_target),
      .reserve          (reserve),
      .busy_valid       (busy_valid),
      .busy_rows        (busy_rows),
      .port_next        (port_next),
      .chain_enable     (1'b1),
      .chain_start_allow(chain_start_allow),
      .chain_block      (chain_block),
      .events           (events),
      .stash_valid      (stash_valid),
      .stash_value      (stash_value),
      .stash_keys       (stash_keys),
      .chain_idle       (unused_chain_idle),
      .chain_read       (chain_read),
      .chain_read_sidx  (chain_read_sidx),
      .move_value       (move_value),
      .parked           (parked),
      .move_next        (unused_move_next),
      .stash_valid_next (unused_stash_valid_next),
      .parked_next      (unused_parked_next)
  );

  szp_lookup_coid_location #(
      .NUM_HANDLES(NUM_HANDLES),
      .ROW_W(ROW_W)
  ) u_location (
      .clk                  (clk),
      .rst                  (rst),
      .init_valid           (init_valid),
      .init_index           (init_index),
      .insert_valid         (insert_target[0].valid),
      .insert_index         (insert_value[0][GEN_W+:HANDLE_INDEX_W]),
      .insert_generation    (insert_value[0][GEN_W-1:0]),
      .insert_way           (insert_target[0].way),
      .insert_row           (insert_target[0].row[ROW_W-1:0]),
      .insert_pos           (insert_target[0].pos),
      .chain_read           (chain_read),
      .chain_index          (stash_value[chain_read_sidx][GEN_W+:HANDLE_INDEX_W]),
      .chain_generation     (stash_value[chain_read_sidx][GEN_W-1:0]),
      .move_valid           (events.move.valid),
      .move_index           (move_value[GEN_W+:HANDLE_INDEX_W]),
      .move_generation      (move_value[GEN_W-1:0]),
      .move_way             (events.move.way),
      .move_row             (events.move.row[ROW_W-1:0]),
      .move_pos             (events.move.pos),
      .chain_start_allow    (chain_start_allow),
      .chain_block          (location_block),
      .delete_request       (delete_request),
      .delete_index         (delete_request_value[GEN_W+:HANDLE_INDEX_W]),
      .resolve_index        (delete_resolve_value[GEN_W+:HANDLE_INDEX_W]),
      .resolve_generation   (delete_resolve_value[GEN_W-1:0]),
      .resolve_match        (resolve_match),
      .resolve_way          (resolve_way),
      .resolve_row          (resolve_row),
      .resolve_pos          (resolve_pos),
      .queue_push           (queue_push),
      .queue_push_index     (queue_push_index),
      .queue_push_generation(queue_push_generation)
  );

  szp_ram_1r1w #(
      .DEPTH(NUM_HANDLES),
      .WIDTH($bits(removed_t))
  ) u_removed (
      .clk    (clk),
      .rst    (rst),
      .rd_en  (delete_request),
      .rd_addr(delete_request_value[GEN_W+:HANDLE_INDEX_W]),
      .rd_data(removed_data),
      .wr_en  (removed_write),
      .wr_addr(removed_write_index),
      .wr_data(removed_write_data)
  );

  // Share the lookup port with keyed retries in cycles without an order. A retry asks for the
  // port a cycle ahead, and an entry that holds the port is not asked for again. A retry removes
  // in its third cycle, so it skips the cycle of a location read, whose removal comes in the same
  // cycle, and stays queued.
  always_comb begin
    logic [RETRY_DEPTH-1:0] candidates;
    candidates = retry_valid;
    if (retry_granted) candidates[retry_head] = 1'b0;
    retry_pick = '0;
    for (int slot = RETRY_DEPTH - 1; slot >= 0; slot--) begin
      if (candidates[slot]) retry_pick = ($clog2(RETRY_DEPTH))'(slot);
    end
    retry_ask = (|candidates) && !init_valid;
    retry_issue = retry_granted && !look_valid && !delete_request && !init_valid;
    lane_valid = look_valid || retry_issue;
  end

  always_ff @(posedge clk) retry_head <= retry_pick;

  // Whether a retry not yet visible in the table covers a lookup result
  function automatic logic retry_covers(input delete_t found);
    retry_covers = 1'b0;
    for (int unsigned slot = 0; slot < RETRY_DEPTH; slot++) begin
      if (retry_valid[slot] && retry_entry[slot] == found) retry_covers = 1'b1;
    end
    for (int unsigned stage = 1; stage <= RETRY_LAST; stage++) begin
      if (retry_stage_valid[stage] && retry_stage[stage] == found) retry_covers = 1'b1;
    end
  endfunction

  // High handle bits stay clear in builds with fewer handles
  assign unused_move_value = ^move_value;

  // Carry records down the pipeline
  always_ff @(posedge clk) begin
    if (rst) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[LAST-1:1], look_valid};
    end
    stage_new <= {stage_new[LAST-1:1], look_new};
    stage_key <= {stage_key[LAST-1:1], look_key};
  end

  // Sample pending inserts and deletes with the RAM read
  always_ff @(posedge clk) begin
    pend_hit[1]   <= 1'b0;
    pend_value[1] <= '0;
    pend_loc[1]   <= LOC_EMPTY;
    for (int unsigned stage = LAST; stage >= STAGE_LEDGER + 1; stage--) begin
      if (stage_plan[stage].valid && stage_key[stage] == look_key) begin
        pend_hit[1] <= 1'b1;
        pend_value[1] <= stage_value[stage];
        pend_loc[1] <= loc_of(
            stage_plan[stage].valid,
            stage_plan[stage].stash,
            stage_plan[stage].way,
            stage_plan[stage].pos,
            stage_plan[stage].sidx
        );
      end
    end
    // A delete that is still reading the location table is confirmed one cycle later, one that
    // matched is covered until its removal is written, and one that misses is covered by the
    // retry entries from then on
    pend_delete_valid[1] <= {location_pending, delete_request, delete_resolve && location_remove};
    pend_delete[1] <= {
      location_pending_entry,
      delete_t'{key: delete_request_key, value: delete_request_value},
      delete_t'{key: delete_resolve_key, value: delete_resolve_value}
    };
    pend_hit[2] <= pend_hit[1];
    pend_value[2] <= pend_value[1];
    pend_loc[2] <= pend_loc[1];
    pend_delete_valid[2][0] <= pend_delete_valid[1][0];
    pend_delete_valid[2][1] <= pend_delete_valid[1][1] && delete_resolve && location_remove;
    pend_delete_valid[2][2] <= pend_delete_valid[1][2];
    pend_delete[2] <= pend_delete[1];
  end

  // Budget the removals that can still park. Every parked removal, every planned RAM insert
  // and the announced chain move can each add at most one, so a new RAM insert is planned only
  // while the sum is below the queue depth, and a chain step only while it leaves one for it.
  always_comb begin
    write_load = LOAD_W'(events.move.valid);
    for (int unsigned index = 0; index < PARK_DEPTH; index++) begin
      write_load = write_load + LOAD_W'(parked[index]);
    end
    for (int unsigned stage = PLAN + 1; stage <= LAST; stage++) begin
      write_load = write_load + LOAD_W'(stage_plan[stage].valid && !stage_plan[stage].stash);
    end
    place_room  = 32'(write_load) < PARK_DEPTH;
    move_room   = 32'(write_load) + 1 < PARK_DEPTH;
    chain_block = location_block || !move_room;
  end

  // Plan the insert at S+9
  track_t plan_track;
  logic [SLOTS-1:0] plan_free;
  logic [STASH_DEPTH-1:0] plan_claimed;
  logic [STASH_DEPTH-1:0] later_claimed;
  logic ahead_stash;
  logic [STASH_DEPTH-1:0] plan_stash;
  logic plan_inplace;
  target_t plan_target;
  logic plan_need;
  logic [2:0] plan_start;
  logic [2:0] plan_slot;
  logic [WAYS-1:0][2:0] plan_room;
  logic plan_way;

  always_comb begin
    plan_track = track(stage_track[PLAN], events);
    plan_need = stage_valid[PLAN] && stage_new[PLAN];
    plan_inplace = plan_track.loc.kind != LOC_NONE;

    // Skip positions that records ahead will write
    plan_free = ~plan_track.occ;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned stage = PLAN + 1; stage <= LAST; stage++) begin
        if (target_hits(stage_plan[stage], slot[2], slot[1:0], plan_track.rows[slot[2]])) begin
          plan_free[slot] = 1'b0;
        end
      end
    end

    plan_claimed = '0;
    later_claimed = stash_valid;
    for (int unsigned stage = PLAN + 1; stage <= LAST; stage++) begin
      if (stage_plan[stage].valid && stage_plan[stage].stash) begin
        plan_claimed[stage_plan[stage].sidx] = 1'b1;
        if (stage > PLAN + 1) later_claimed[stage_plan[stage].sidx] = 1'b1;
      end
    end
    plan_stash = ~stash_valid & ~plan_claimed;

    // The order one ahead may itself have taken the entry of an accepted order
    ahead_stash = stage_plan[PLAN+1].valid && stage_plan[PLAN+1].stash
        && !later_claimed[stage_plan[PLAN+1].sidx];

    // Count free positions per bucket
    for (int unsigned way = 0; way < WAYS; way++) begin
      plan_room[way] = '0;
      for (int unsigned pos = 0; pos < BUCKET_SLOTS; pos++) begin
        plan_room[way] = plan_room[way] + 3'(plan_free[way*BUCKET_SLOTS+pos]);
      end
    end
    plan_way = plan_start[2];
    if (plan_room[1] > plan_room[0]) plan_way = 1'b1;
    if (plan_room[0] > plan_room[1]) plan_way = 1'b0;

    plan_target = '0;
    plan_slot   = plan_start;
    if (plan_inplace) begin
      plan_target.valid = plan_track.loc.kind == LOC_STASH || place_room;
      plan_target.stash = plan_track.loc.kind == LOC_STASH;
      plan_target.way   = plan_track.loc.way;
      plan_target.pos   = plan_track.loc.pos;
      plan_target.row   = plan_track.rows[plan_track.loc.way];
      plan_target.sidx  = plan_track.loc.sidx;
    end else if (place_room && (|plan_free)) begin
      // Take the bucket with more free positions, so few keys reach the stash. A tie and the
      // first position tried follow a rotating start that spreads writes over the slot RAMs.
      plan_target.valid = 1'b1;
      plan_target.way   = plan_way;
      plan_target.row   = plan_track.rows[plan_way];
      for (int offset = BUCKET_SLOTS - 1; offset >= 0; offset--) begin
        plan_slot = {plan_way, plan_start[1:0] + 2'(offset)};
        if (plan_free[plan_slot]) plan_target.pos = plan_slot[1:0];
      end
    end else if (|plan_stash) begin
      plan_target.valid = 1'b1;
      plan_target.stash = 1'b1;
      for (int sidx = STASH_DEPTH - 1; sidx >= 0; sidx--) begin
        if (plan_stash[sidx]) plan_target.sidx = SIDX_W'(sidx);
      end
    end else if (ahead_stash) begin
      // Take the entry of the order one ahead, which is free only if that order is rejected
      plan_target.valid = 1'b1;
      plan_target.stash = 1'b1;
      plan_target.sidx  = stage_plan[PLAN+1].sidx;
    end
    plan_target.valid = plan_target.valid && plan_need;

    // Verdict per accept combination
    for (int unsigned combination = 0; combination < 4; combination++) begin
      logic fits;
      fits = (place_room && (|plan_free)) || (|plan_stash)
          || (combination[0] == 1'b0 && ahead_stash);
      if (plan_inplace) fits = plan_track.loc.kind == LOC_STASH || place_room;
      verdict[combination] = (plan_need && !fits) ? REASON_CAPACITY_COID : REASON_NONE;
    end
  end

  // Advance the start position with every new placement
  always_ff @(posedge clk) begin
    if (rst) plan_start <= '0;
    else if (plan_target.valid && !plan_inplace) plan_start <= plan_start + 3'd1;
  end

  // Combine the snapshot at S+2, then follow table changes
  logic [VALUE_W-1:0] snapshot_value;

  assign snapshot_value = pend_hit[2] ? pend_value[2] : core_result_value;
  assign result_handle_ahead = snapshot_value[GEN_W+:HANDLE_W];

  always_ff @(posedge clk) begin
    logic hit;
    logic [VALUE_W-1:0] value;
    track_t state;
    delete_t found;
    hit   = pend_hit[2] || core_result_hit;
    value = snapshot_value;
    state = core_result_track;
    if (pend_hit[2]) state.loc = pend_loc[2];
    found = '{key: stage_key[2], value: value};
    for (int unsigned index = 0; index < 3; index++) begin
      if (pend_delete_valid[2][index] && pend_delete[2][index] == found) hit = 1'b0;
    end
    if (retry_covers(found)) hit = 1'b0;
    result_hit <= core_result_valid && stage_valid[2] && hit;
    result_value <= value;
    stage_found <= {stage_found[LAST-1:3], value};
    stage_track[3] <= track(state, events);
    for (int unsigned stage = 3; stage < LAST; stage++) begin
      stage_track[stage+1] <= track(stage_track[stage], events);
    end

    // Keep plans of accepted orders
    if (rst) begin
      stage_plan <= '0;
    end else begin
      stage_plan[PLAN+1] <= plan_target;
      stage_plan[STAGE_LEDGER+1] <= stage_plan[STAGE_LEDGER];
      stage_plan[STAGE_LEDGER+1].valid <= stage_plan[STAGE_LEDGER].valid && accept;
      stage_plan[LAST] <= stage_plan[LAST-1];
    end
    stage_inplace <= {stage_inplace[LAST-1:PLAN+1], plan_inplace};
    stage_value   <= {stage_value[LAST-1], accept_value};
  end

  // Insert at L+2
  always_comb begin
    insert_target = '0;
    insert_key = '0;
    insert_value = '0;
    insert_target[0] = stage_plan[LAST];
    insert_key[0] = stage_key[LAST];
    insert_value[0] = stage_value[LAST];
  end

  // Resolve a delete through the location table at L+2
  always_ff @(posedge clk) begin
    if (rst) begin
      delete_request <= 1'b0;
      delete_resolve <= 1'b0;
    end else begin
      delete_request <= delete_valid;
      delete_resolve <= delete_request;
    end
    delete_request_value <= delete_value;
    delete_request_key <= delete_key;
    delete_resolve_value <= delete_request_value;
    delete_resolve_key <= delete_request_key;
    delete_rows[0] <= ROW_W'(hash_way0(HASH_KEY_W'(delete_request_key)));
    delete_rows[1] <= ROW_W'(hash_way1(HASH_KEY_W'(delete_request_key)));
  end

  // Remember the generation that each handle last removed, so a repeated delete misses
  always_comb begin
    removed_write = init_valid || location_remove;
    removed_write_index = init_valid ? init_index : delete_resolve_value[GEN_W+:HANDLE_INDEX_W];
    removed_write_data = '{valid: !init_valid, generation: delete_resolve_value[GEN_W-1:0]};
  end

  always_ff @(posedge clk) begin
    if (rst) removed_last_valid <= 1'b0;
    else removed_last_valid <= removed_write;
    removed_last_index <= removed_write_index;
    removed_last_data  <= removed_write_data;
  end

  // Match a delete against the location entry and the slot it names
  removed_t resolve_removed;
  logic resolve_current;
  logic resolve_in_stash;

  always_comb begin
    resolve_removed = removed_data;
    if (removed_last_valid
        && removed_last_index == delete_resolve_value[GEN_W+:HANDLE_INDEX_W]) begin
      resolve_removed = removed_last_data;
    end

    resolve_current = delete_resolve && resolve_match
        && !(resolve_removed.valid
        && resolve_removed.generation == delete_resolve_value[GEN_W-1:0]);

    location_target = '0;
    location_target.valid = 1'b1;
    location_target.way = resolve_way;
    location_target.pos = resolve_pos;
    location_target.row = row_t'(resolve_row);
    resolve_in_stash = 1'b0;
    for (int sidx = STASH_DEPTH - 1; sidx >= 0; sidx--) begin
      if (stash_valid[sidx] && stash_value[sidx] == delete_resolve_value
          && stash_keys[sidx] == delete_resolve_key) begin
        location_target = '0;
        location_target.valid = 1'b1;
        location_target.stash = 1'b1;
        location_target.sidx = SIDX_W'(sidx);
        resolve_in_stash = 1'b1;
      end
    end

    // The key must hash to the bucket the entry names, otherwise it is retried by key
    location_remove = resolve_current
        && (resolve_in_stash || resolve_row == delete_rows[resolve_way]);
    retry_push = delete_resolve && !location_remove;
  end

  // Remove a retried key if it still holds the delete's handle and generation. The core compares
  // the found value with the retry's at S+1 and registers the result, so the compare stays off
  // the path from the removal to the slot RAM writes.
  always_comb begin
    retry_target = '0;
    retry_target.valid = 1'b1;
    retry_target.stash = core_result_track.loc.kind == LOC_STASH;
    retry_target.way = core_result_track.loc.way;
    retry_target.pos = core_result_track.loc.pos;
    retry_target.row = core_result_track.rows[core_result_track.loc.way];
    retry_target.sidx = core_result_track.loc.sidx;
    retry_remove = retry_stage_valid[2] && core_result_expected
        && core_result_track.loc.kind != LOC_NONE && !retry_overwritten[2];

    remove_target = '0;
    if (location_apply) remove_target = location_pending_target;
    else if (retry_remove) remove_target = retry_target;
  end

  // Register a matched removal, following this cycle's chain move, so that the location read
  // ends at a register. A new order's insert of the same key in the cycle between overwrites
  // the entry in place, so the removal is then dropped. That insert is compared before the
  // register, which keeps the compare off the path from the removal to the verdict.
  assign location_next = follow_move(location_target, events.move);

  always_ff @(posedge clk) begin
    if (rst) begin
      location_pending <= 1'b0;
      location_overwritten <= 1'b0;
    end else begin
      location_pending <= location_remove;
      location_overwritten <= target_same(location_next, insert_target[0]);
    end
    location_pending_target <= location_next;
    location_pending_entry  <= '{key: delete_resolve_key, value: delete_resolve_value};
  end

  assign location_apply = location_pending && !location_overwritten;

  // Keep retries until a cycle without an order or a location read
  always_comb begin
    logic [RETRY_DEPTH-1:0] left;
    left = retry_valid;
    if (retry_issue) left[retry_head] = 1'b0;
    retry_room = !(&left);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      retry_valid <= '0;
      retry_stage_valid <= '0;
    end else begin
      logic [RETRY_DEPTH-1:0] next_valid;
      logic placed;
      next_valid = retry_valid;
      if (retry_issue) next_valid[retry_head] = 1'b0;
      placed = 1'b0;
      for (int unsigned slot = 0; slot < RETRY_DEPTH; slot++) begin
        if (retry_push && !placed && !next_valid[slot]) begin
          next_valid[slot] = 1'b1;
          retry_entry[slot] <= '{key: delete_resolve_key, value: delete_resolve_value};
          placed = 1'b1;
        end
      end
      retry_valid <= next_valid;
      retry_stage_valid <= {retry_stage_valid[RETRY_LAST-1:1], retry_issue};
    end
    retry_stage <= {retry_stage[RETRY_LAST-1:1], retry_entry[retry_head]};

    // An insert of the same key while the retry reads, or in the cycle of its removal, replaces
    // the entry it found. The insert of the removal's cycle is compared a cycle early, one stage
    // before the insert, so the key compare stays off the removal's path.
    retry_overwritten[1] <= insert_target[0].valid && insert_key[0] == retry_entry[retry_head].key;
    retry_overwritten[2] <= retry_overwritten[1]
        || (insert_target[0].valid && insert_key[0] == retry_stage[1].key)
        || (stage_plan[LAST-1].valid && stage_key[LAST-1] == retry_stage[1].key);
  end

  // Queue an invalidation when an insert overwrites a stale entry that is still present
  always_comb begin
    queue_push = stage_plan[LAST].valid && stage_inplace[LAST]
        && stage_track[LAST].loc.kind != LOC_NONE
        && !(remove_target.valid && remove_target.stash == stage_plan[LAST].stash
        && remove_target.way == stage_plan[LAST].way && remove_target.pos == stage_plan[LAST].pos
        && remove_target.row == stage_plan[LAST].row
        && remove_target.sidx == stage_plan[LAST].sidx);
    queue_push_index = stage_found[LAST][GEN_W+:HANDLE_INDEX_W];
    queue_push_generation = stage_found[LAST][GEN_W-1:0];
    if (queue_push_index == insert_value[0][GEN_W+:HANDLE_INDEX_W]) queue_push = 1'b0;
  end

  // Tell the chain what to leave alone
  always_comb begin
    reserve = '0;
    if (stage_valid[PLAN] && stage_new[PLAN] && stage_track[PLAN].loc.kind == LOC_STASH) begin
      reserve[0].valid = 1'b1;
      reserve[0].stash = 1'b1;
      reserve[0].sidx  = stage_track[PLAN].loc.sidx;
    end
    for (int unsigned stage = PLAN + 1; stage <= LAST; stage++) begin
      reserve[stage-PLAN] = stage_plan[stage];
    end
    busy_valid = stage_valid[PLAN] && stage_new[PLAN];
    busy_rows = stage_track[PLAN].rows;
    port_next = '0;
    port_next[0] = stage_plan[LAST-1];
  end

endmodule
