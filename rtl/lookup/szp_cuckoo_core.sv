// Cuckoo table core

module szp_cuckoo_core
  import szp_lookup_pkg::*;
#(
    parameter int unsigned KEY_W = 32,
    parameter int unsigned VALUE_W = 16,
    parameter int unsigned ROWS = 8192,
    parameter int unsigned LANES = 1,
    parameter int unsigned RESERVED = 4,
    parameter int unsigned BUSY = 1,
    parameter int unsigned CAM_DEPTH = 4,
    parameter int unsigned MAX_STEPS = 16,
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned ENTRY_W = 1 + KEY_W + VALUE_W
) (
    input logic clk,
    input logic rst,

    // Initialization sweep
    input logic init_valid,
    input logic [ROW_W-1:0] init_row,

    // Lookups at S
    input logic [LANES-1:0] lane_valid,
    input logic [LANES-1:0][KEY_W-1:0] lane_key,

    // Key a lane looks up instead when it has no slot key, hashed beside the slot's
    input logic [LANES-1:0] lane_take_other,
    input logic [LANES-1:0][KEY_W-1:0] lane_other_key,

    // Value each lane expects to find, given at S+1
    input logic [LANES-1:0][VALUE_W-1:0] lane_expect,

    // Keys that may look up in the next cycle. The slot RAMs read a cycle ahead, so a lane looks
    // up its slot key only after ahead_valid, and its other key only while other_granted.
    input logic [LANES-1:0] ahead_valid,
    input logic [LANES-1:0][KEY_W-1:0] ahead_key,
    input logic [LANES-1:0] ahead_other,
    input logic [LANES-1:0][KEY_W-1:0] ahead_other_key,
    output logic [LANES-1:0] other_granted,

    // Lookup snapshots at S+2
    output logic [LANES-1:0] result_valid,
    output logic [LANES-1:0] result_hit,
    output logic [LANES-1:0] result_expected,
    output logic [LANES-1:0][VALUE_W-1:0] result_value,
    output track_t [LANES-1:0] result_track,

    // Inserts and one removal, applied in this cycle
    input target_t [1:0] insert_target,
    input logic [1:0][KEY_W-1:0] insert_key,
    input logic [1:0][VALUE_W-1:0] insert_value,
    input target_t remove_target,

    // Positions and buckets the chain must leave alone
    input target_t [RESERVED-1:0] reserve,
    input logic [BUSY-1:0] busy_valid,
    input row_t [BUSY-1:0][WAYS-1:0] busy_rows,
    input target_t [1:0] port_next,
    input logic chain_enable,
    input logic chain_start_allow,
    input logic chain_block,

    // Table state
    output table_events_t events,
    output logic [STASH_DEPTH-1:0] stash_valid,
    output logic [STASH_DEPTH-1:0][VALUE_W-1:0] stash_value,
    output logic [STASH_DEPTH-1:0][KEY_W-1:0] stash_keys,
    output logic chain_idle,
    output logic chain_read,
    output logic [SIDX_W-1:0] chain_read_sidx,
    output logic [VALUE_W-1:0] move_value,
    output logic [CAM_DEPTH-1:0] parked,

    // Chain move, stash and parked removals of the next cycle
    output move_event_t move_next,
    output logic [STASH_DEPTH-1:0] stash_valid_next,
    output logic [CAM_DEPTH-1:0] parked_next
);

  typedef struct packed {
    logic valid;
    logic [KEY_W-1:0] key;
    logic [VALUE_W-1:0] value;
  } entry_t;

  // RAM ports
  logic [LANES-1:0][WAYS-1:0] read_enable;
  logic [LANES-1:0][WAYS-1:0][ROW_W-1:0] read_row;
  entry_t [LANES-1:0][SLOTS-1:0] read_data;
  logic [SLOTS-1:0] write_enable;
  logic [SLOTS-1:0][ROW_W-1:0] write_row;
  entry_t [SLOTS-1:0] write_data;

  // Stash
  logic [STASH_DEPTH-1:0] stash_used;
  logic [STASH_DEPTH-1:0][KEY_W-1:0] stash_key;
  logic [STASH_DEPTH-1:0][VALUE_W-1:0] stash_data;
  logic [STASH_DEPTH-1:0] stash_from_valid;
  logic [STASH_DEPTH-1:0] stash_from_way;

  // Removals waiting for a free write port
  logic [CAM_DEPTH-1:0] cam_valid;
  logic [CAM_DEPTH-1:0] cam_way;
  logic [CAM_DEPTH-1:0][1:0] cam_pos;
  logic [CAM_DEPTH-1:0][ROW_W-1:0] cam_row;

  // Chain state
  logic chain_reading;
  logic chain_decide;
  logic [SIDX_W-1:0] chain_sidx;
  logic [SIDX_W-1:0] chain_pointer;
  logic [$clog2(LANES+1)-1:0] chain_lane;
  logic [WAYS-1:0][ROW_W-1:0] chain_rows;
  logic [SLOTS-1:0] chain_cam;
  logic chain_abort;
  logic [$clog2(MAX_STEPS+1)-1:0] chain_steps;
  logic [15:0] lfsr;

  // Announced move, executed the cycle after the decision
  logic move_valid;
  logic move_swap;
  logic move_way;
  logic [1:0] move_pos;
  logic [ROW_W-1:0] move_row;
  logic [SIDX_W-1:0] move_sidx;
  logic [KEY_W-1:0] victim_key;
  logic [VALUE_W-1:0] victim_value;

  table_events_t events_last;

  function automatic logic [WAYS-1:0][ROW_W-1:0] rows_of(input logic [KEY_W-1:0] key);
    rows_of[0] = ROW_W'(hash_way0(HASH_KEY_W'(key)));
    rows_of[1] = ROW_W'(hash_way1(HASH_KEY_W'(key)));
  endfunction

  function automatic row_t widen(input logic [ROW_W-1:0] row);
    widen = row_t'(row);
  endfunction

  // Slot RAMs, one per position of a way
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    if (LANES == 1) begin : g_one
      szp_ram_1r1w #(
          .DEPTH     (ROWS),
          .WIDTH     (ENTRY_W),
          .READ_AHEAD(1'b1)
      ) u_ram (
          .clk    (clk),
          .rst    (rst),
          .rd_en  (read_enable[0][slot/BUCKET_SLOTS]),
          .rd_addr(read_row[0][slot/BUCKET_SLOTS]),
          .rd_data(read_data[0][slot]),
          .wr_en  (write_enable[slot]),
          .wr_addr(write_row[slot]),
          .wr_data(write_data[slot])
      );
    end else begin : g_two
      szp_ram_2r1w #(
          .DEPTH     (ROWS),
          .WIDTH     (ENTRY_W),
          .READ_AHEAD(1'b1)
      ) u_ram (
          .clk      (clk),
          .rst      (rst),
          .rd_en_a  (read_enable[0][slot/BUCKET_SLOTS]),
          .rd_addr_a(read_row[0][slot/BUCKET_SLOTS]),
          .rd_data_a(read_data[0][slot]),
          .rd_en_b  (read_enable[LANES-1][slot/BUCKET_SLOTS]),
          .rd_addr_b(read_row[LANES-1][slot/BUCKET_SLOTS]),
          .rd_data_b(read_data[LANES-1][slot]),
          .wr_en    (write_enable[slot]),
          .wr_addr  (write_row[slot]),
          .wr_data  (write_data[slot])
      );
    end
  end

  // Pick a stash entry and a free read port for the chain
  logic [STASH_DEPTH-1:0] chain_candidates;
  logic chain_start;
  logic [SIDX_W-1:0] chain_pick;
  logic [$clog2(LANES+1)-1:0] free_lane;
  logic free_lane_found;

  always_comb begin
    chain_candidates = stash_used;
    for (int unsigned index = 0; index < RESERVED; index++) begin
      if (reserve[index].valid && reserve[index].stash) begin
        chain_candidates[reserve[index].sidx] = 1'b0;
      end
    end

    chain_pick = chain_pointer;
    for (int unsigned offset = STASH_DEPTH; offset > 0; offset--) begin
      logic [SIDX_W-1:0] index;
      index = chain_pointer + SIDX_W'(offset - 1);
      if (chain_candidates[index]) chain_pick = index;
    end

    free_lane = '0;
    free_lane_found = 1'b0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (!ahead_valid[lane] && !ahead_other[lane]) begin
        free_lane = ($clog2(LANES + 1))'(lane);
        free_lane_found = 1'b1;
      end
    end

    chain_start = !chain_reading && !chain_decide && !move_valid && chain_enable
        && chain_start_allow && !init_valid && (|chain_candidates) && free_lane_found;
  end

  // Present the reads of the next cycle: the slot key first, then the other key, then the
  // chain. The rows of every key are hashed before the choice, so that the valid bits do not
  // pass through the hash.
  logic [LANES-1:0][KEY_W-1:0] look_key;
  logic [LANES-1:0][WAYS-1:0][ROW_W-1:0] ahead_rows;
  logic [LANES-1:0][WAYS-1:0][ROW_W-1:0] ahead_other_rows;
  logic [WAYS-1:0][ROW_W-1:0] pick_rows;
  logic [LANES-1:0] other_claim;

  always_comb begin
    pick_rows = rows_of(stash_key[chain_pick]);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      ahead_rows[lane] = rows_of(ahead_key[lane]);
      ahead_other_rows[lane] = rows_of(ahead_other_key[lane]);
      other_claim[lane] = ahead_other[lane] && !ahead_valid[lane];
      for (int unsigned way = 0; way < WAYS; way++) begin
        read_enable[lane][way] = ahead_valid[lane] || ahead_other[lane]
            || (chain_start && 32'(free_lane) == lane);
        read_row[lane][way] = ahead_valid[lane] ? ahead_rows[lane][way]
            : ahead_other[lane] ? ahead_other_rows[lane][way] : pick_rows[way];
      end
    end
  end

  // Rows that the RAMs read in this cycle
  logic [LANES-1:0][WAYS-1:0][ROW_W-1:0] lane_rows;

  always_ff @(posedge clk) begin
    if (rst) other_granted <= '0;
    else other_granted <= other_claim;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned way = 0; way < WAYS; way++) lane_rows[lane][way] <= read_row[lane][way];
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      look_key[lane] = lane_take_other[lane] ? lane_other_key[lane] : lane_key[lane];
    end
  end

  // Mask removals that have not reached the RAM yet
  function automatic logic [SLOTS-1:0] cam_mask(input logic [WAYS-1:0][ROW_W-1:0] rows);
    cam_mask = '0;
    for (int unsigned index = 0; index < CAM_DEPTH; index++) begin
      if (cam_valid[index] && cam_row[index] == rows[cam_way[index]]) begin
        cam_mask[slot_of(cam_way[index], cam_pos[index])] = 1'b1;
      end
    end
  endfunction

  // Whether this cycle's changes touch two buckets or a stash entry
  function automatic logic touches(input table_events_t change,
                                   input logic [WAYS-1:0][ROW_W-1:0] rows,
                                   input logic [SIDX_W-1:0] sidx);
    touches = 1'b0;
    if (change.move.valid && (change.move.row == widen(
            rows[change.move.way]
        ) || change.move.sidx == sidx)) begin
      touches = 1'b1;
    end
    for (int unsigned port = 0; port < 2; port++) begin
      if (change.write[port].valid && change.write[port].row == widen(
              rows[change.write[port].way]
          )) begin
        touches = 1'b1;
      end
    end
    if (change.remove.valid && change.remove.row == widen(rows[change.remove.way])) begin
      touches = 1'b1;
    end
    if (change.stash_remove.valid && change.stash_remove.sidx == sidx) touches = 1'b1;
  endfunction

  // Lookup front end, stage S
  logic [LANES-1:0] stage1_valid;
  logic [LANES-1:0][KEY_W-1:0] stage1_key;
  logic [LANES-1:0][WAYS-1:0][ROW_W-1:0] stage1_rows;
  logic [LANES-1:0][STASH_DEPTH-1:0] stage1_stash_hit;
  logic [LANES-1:0][VALUE_W-1:0] stage1_stash_value;
  logic [LANES-1:0][SLOTS-1:0] stage1_cam;

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [STASH_DEPTH-1:0] hit;
      logic [VALUE_W-1:0] value;
      hit   = '0;
      value = '0;
      for (int unsigned sidx = 0; sidx < STASH_DEPTH; sidx++) begin
        hit[sidx] = stash_used[sidx] && stash_key[sidx] == look_key[lane];
        if (hit[sidx]) value = value | stash_data[sidx];
      end
      stage1_key[lane] <= look_key[lane];
      stage1_rows[lane] <= lane_rows[lane];
      stage1_stash_hit[lane] <= hit;
      stage1_stash_value[lane] <= value;
      stage1_cam[lane] <= cam_mask(lane_rows[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) stage1_valid <= '0;
    else stage1_valid <= lane_valid & {LANES{!init_valid}};
  end

  // Lookup front end, stage S+1
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [SLOTS-1:0] occupied;
      logic [SLOTS-1:0] hit;
      logic [VALUE_W-1:0] value;
      logic expected;
      track_t state;
      occupied = '0;
      hit = '0;
      value = stage1_stash_value[lane];
      expected = (|stage1_stash_hit[lane]) && stage1_stash_value[lane] == lane_expect[lane];
      state.loc = LOC_EMPTY;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        occupied[slot] = read_data[lane][slot].valid && !stage1_cam[lane][slot];
        hit[slot] = occupied[slot] && read_data[lane][slot].key == stage1_key[lane];
      end
      for (int sidx = STASH_DEPTH - 1; sidx >= 0; sidx--) begin
        if (stage1_stash_hit[lane][sidx]) begin
          state.loc.kind = LOC_STASH;
          state.loc.sidx = SIDX_W'(sidx);
        end
      end
      for (int slot = SLOTS - 1; slot >= 0; slot--) begin
        if (hit[slot]) begin
          state.loc.kind = LOC_RAM;
          state.loc.way = slot[2];
          state.loc.pos = slot[1:0];
          value = read_data[lane][slot].value;
          expected = read_data[lane][slot].value == lane_expect[lane];
        end
      end
      state.rows[0] = widen(stage1_rows[lane][0]);
      state.rows[1] = widen(stage1_rows[lane][1]);
      state.occ = occupied;
      result_hit[lane]   <= (|hit) || (|stage1_stash_hit[lane]);
      result_value[lane] <= value;
      result_expected[lane] <= expected;
      result_track[lane] <= track(track(state, events_last), events);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) result_valid <= '0;
    else result_valid <= stage1_valid;
  end

  // Map the removal through this cycle's move
  target_t removal;
  logic removal_suppressed;

  always_comb begin
    removal = remove_target;
    if (remove_target.valid && move_valid) begin
      if (remove_target.stash && remove_target.sidx == move_sidx) begin
        removal.stash = 1'b0;
        removal.way   = move_way;
        removal.pos   = move_pos;
        removal.row   = widen(move_row);
      end else if (!remove_target.stash && move_swap && remove_target.way == move_way
                   && remove_target.pos == move_pos && remove_target.row == widen(
              move_row
          )) begin
        removal.stash = 1'b1;
        removal.sidx  = move_sidx;
      end
    end

    // An insert of the same key overwrites the removed entry
    removal_suppressed = 1'b0;
    for (int unsigned port = 0; port < 2; port++) begin
      if (insert_target[port].valid && removal.valid
          && insert_target[port].stash == removal.stash) begin
        if (removal.stash ? insert_target[port].sidx == removal.sidx
            : insert_target[port].way == removal.way && insert_target[port].pos == removal.pos
            && insert_target[port].row == removal.row) begin
          removal_suppressed = 1'b1;
        end
      end
    end
  end

  // Publish this cycle's changes
  always_comb begin
    events.move.valid = move_valid;
    events.move.swap  = move_swap;
    events.move.way   = move_way;
    events.move.pos   = move_pos;
    events.move.row   = widen(move_row);
    events.move.sidx  = move_sidx;
    for (int unsigned port = 0; port < 2; port++) begin
      events.write[port].valid = insert_target[port].valid && !insert_target[port].stash;
      events.write[port].way   = insert_target[port].way;
      events.write[port].pos   = insert_target[port].pos;
      events.write[port].row   = insert_target[port].row;
    end
    events.remove.valid = removal.valid && !removal_suppressed && !removal.stash;
    events.remove.way = removal.way;
    events.remove.pos = removal.pos;
    events.remove.row = removal.row;
    events.stash_remove.valid = removal.valid && !removal_suppressed && removal.stash;
    events.stash_remove.sidx = removal.sidx;
  end

  always_ff @(posedge clk) begin
    if (rst) events_last <= '0;
    else events_last <= events;
  end

  // Slot RAM writes and parked removals
  szp_cuckoo_writes #(
      .KEY_W(KEY_W),
      .VALUE_W(VALUE_W),
      .ROWS(ROWS),
      .CAM_DEPTH(CAM_DEPTH)
  ) u_writes (
      .clk          (clk),
      .rst          (rst),
      .init_valid   (init_valid),
      .init_row     (init_row),
      .insert_target(insert_target),
      .insert_key   (insert_key),
      .insert_value (insert_value),
      .move_valid   (move_valid),
      .move_way     (move_way),
      .move_pos     (move_pos),
      .move_row     (move_row),
      .move_key     (stash_key[move_sidx]),
      .move_data    (stash_data[move_sidx]),
      .remove_event (events.remove),
      .write_enable (write_enable),
      .write_row    (write_row),
      .write_data   (write_data),
      .cam_valid    (cam_valid),
      .cam_valid_next(parked_next),
      .cam_way      (cam_way),
      .cam_pos      (cam_pos),
      .cam_row      (cam_row)
  );

  // Update the stash
  always_comb begin
    for (int unsigned sidx = 0; sidx < STASH_DEPTH; sidx++) begin
      logic inserted;
      inserted = 1'b0;
      for (int unsigned port = 0; port < 2; port++) begin
        if (insert_target[port].valid && insert_target[port].stash
            && 32'(insert_target[port].sidx) == sidx) begin
          inserted = 1'b1;
        end
      end
      stash_valid_next[sidx] = stash_used[sidx];
      if (events.stash_remove.valid && 32'(events.stash_remove.sidx) == sidx) begin
        stash_valid_next[sidx] = 1'b0;
      end else if (inserted) begin
        stash_valid_next[sidx] = 1'b1;
      end else if (move_valid && 32'(move_sidx) == sidx) begin
        stash_valid_next[sidx] = move_swap;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      stash_used <= '0;
    end else begin
      stash_used <= stash_valid_next;
      for (int unsigned sidx = 0; sidx < STASH_DEPTH; sidx++) begin
        logic inserted;
        inserted = 1'b0;
        for (int unsigned port = 0; port < 2; port++) begin
          if (insert_target[port].valid && insert_target[port].stash
              && 32'(insert_target[port].sidx) == sidx) begin
            inserted = 1'b1;
            stash_key[sidx] <= insert_key[port];
            stash_data[sidx] <= insert_value[port];
            stash_from_valid[sidx] <= 1'b0;
          end
        end
        if (!(events.stash_remove.valid && 32'(events.stash_remove.sidx) == sidx) && !inserted
            && move_valid && 32'(move_sidx) == sidx) begin
          stash_key[sidx] <= victim_key;
          stash_data[sidx] <= victim_value;
          stash_from_valid[sidx] <= 1'b1;
          stash_from_way[sidx] <= move_way;
        end
      end
    end
  end

  // Decide a chain step from the two buckets read last cycle
  logic [SLOTS-1:0] decide_occupied;
  logic [SLOTS-1:0] decide_excluded;
  logic [SLOTS-1:0] decide_free;
  logic [SLOTS-1:0] decide_victims;
  logic [WAYS-1:0] decide_allowed;
  logic decide_go;
  logic decide_move;
  logic decide_swap;
  logic [2:0] decide_slot;
  logic [2:0] decide_preferred;

  always_comb begin
    decide_allowed = '1;
    if (stash_from_valid[chain_sidx]) begin
      decide_allowed[stash_from_way[chain_sidx]] = 1'b0;
    end

    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      logic way;
      logic [1:0] pos;
      way = slot[2];
      pos = slot[1:0];
      decide_occupied[slot] = read_data[chain_lane][slot].valid && !chain_cam[slot];
      decide_excluded[slot] = 1'b0;
      for (int unsigned index = 0; index < RESERVED; index++) begin
        if (target_hits(reserve[index], way, pos, widen(chain_rows[way]))) begin
          decide_excluded[slot] = 1'b1;
        end
      end
      for (int unsigned index = 0; index < BUSY; index++) begin
        if (busy_valid[index] && busy_rows[index][way] == widen(chain_rows[way])) begin
          decide_excluded[slot] = 1'b1;
        end
      end
      for (int unsigned port = 0; port < 2; port++) begin
        if (port_next[port].valid && !port_next[port].stash && port_next[port].way == way
            && port_next[port].pos == pos) begin
          decide_excluded[slot] = 1'b1;
        end
      end
      decide_free[slot] = decide_allowed[way] && !decide_occupied[slot] && !decide_excluded[slot];
      decide_victims[slot] = decide_allowed[way] && decide_occupied[slot] && !decide_excluded[slot];
    end

    decide_go = chain_decide && !chain_abort && !chain_block && !init_valid
        && stash_used[chain_sidx] && !touches(events, chain_rows, chain_sidx);
    for (int unsigned index = 0; index < RESERVED; index++) begin
      if (reserve[index].valid && reserve[index].stash && reserve[index].sidx == chain_sidx) begin
        decide_go = 1'b0;
      end
    end

    decide_move = 1'b0;
    decide_swap = 1'b0;
    decide_slot = '0;
    decide_preferred = {(&decide_allowed) ? lfsr[2] : decide_allowed[1], lfsr[1:0]};
    if (decide_go && (|decide_free)) begin
      decide_move = 1'b1;
      for (int slot = SLOTS - 1; slot >= 0; slot--) begin
        if (decide_free[slot]) decide_slot = 3'(slot);
      end
    end else if (decide_go && (|decide_victims) && 32'(chain_steps) < MAX_STEPS) begin
      decide_move = 1'b1;
      decide_swap = 1'b1;
      for (int slot = SLOTS - 1; slot >= 0; slot--) begin
        if (decide_victims[slot]) decide_slot = 3'(slot);
      end
      if (decide_victims[decide_preferred]) decide_slot = decide_preferred;
    end
  end

  // Run the chain. A step picks its stash entry a cycle before the RAMs read its buckets, so a
  // change to the entry or the buckets in either cycle aborts it, as does a busy location port.
  always_ff @(posedge clk) begin
    if (rst) begin
      chain_reading <= 1'b0;
      chain_decide <= 1'b0;
      chain_pointer <= '0;
      chain_steps <= '0;
      move_valid <= 1'b0;
      lfsr <= 16'h0001;
    end else begin
      lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
      move_valid <= decide_move;
      chain_reading <= chain_start;
      chain_decide <= chain_reading;

      if (chain_start) begin
        chain_sidx <= chain_pick;
        chain_lane <= free_lane;
        chain_rows <= pick_rows;
        chain_abort <= touches(events, pick_rows, chain_pick);
      end

      if (chain_reading) begin
        chain_cam <= cam_mask(chain_rows);
        chain_abort <= chain_abort || touches(events, chain_rows, chain_sidx)
            || !chain_start_allow;
      end

      if (chain_decide) begin
        if (decide_move && !decide_swap) begin
          chain_steps   <= '0;
          chain_pointer <= chain_sidx + 1'b1;
        end else if (decide_swap) begin
          chain_steps <= chain_steps + 1'b1;
        end else if (decide_go && 32'(chain_steps) >= MAX_STEPS) begin
          chain_steps   <= '0;
          chain_pointer <= chain_sidx + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (decide_move) begin
      move_swap <= decide_swap;
      move_way <= decide_slot[2];
      move_pos <= decide_slot[1:0];
      move_row <= chain_rows[decide_slot[2]];
      move_sidx <= chain_sidx;
      victim_key <= read_data[chain_lane][decide_slot].key;
      victim_value <= read_data[chain_lane][decide_slot].value;
    end
  end

  assign stash_valid = stash_used;
  assign stash_value = stash_data;
  assign stash_keys = stash_key;
  assign chain_idle = !chain_reading && !chain_decide && !move_valid;
  assign chain_read = chain_reading && chain_start_allow;
  assign chain_read_sidx = chain_sidx;
  assign move_value = stash_data[move_sidx];
  assign parked = cam_valid;

  always_comb begin
    move_next.valid = decide_move;
    move_next.swap  = decide_swap;
    move_next.way   = decide_slot[2];
    move_next.pos   = decide_slot[1:0];
    move_next.row   = widen(chain_rows[decide_slot[2]]);
    move_next.sidx  = chain_sidx;
  end

endmodule
