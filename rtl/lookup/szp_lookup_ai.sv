// Positions table

module szp_lookup_ai
  import szp_pkg::*;
  import szp_lookup_pkg::*;
#(
    parameter int unsigned NUM_HANDLES = 65536,
    localparam int unsigned HANDLE_INDEX_W = $clog2(NUM_HANDLES),
    localparam int unsigned KEY_W = ACCOUNT_FIELD_W + INSTRUMENT_ID_W,
    localparam int unsigned VALUE_W = AI_INDEX_W,
    localparam int unsigned COUNT_W = $clog2(NUM_HANDLES + 1)
) (
    input logic clk,
    input logic rst,

    // Initialization sweep
    input logic init_valid,
    input logic [HANDLE_INDEX_W-1:0] init_index,

    // Lanes at S, 0 order and 1 execution
    input logic [1:0] look_valid,
    input logic [1:0][KEY_W-1:0] look_key,
    input logic order_allocates,

    // Keys of the next slot a cycle ahead, with a readback's pair beside the order's
    input logic [1:0] ahead_valid,
    input logic [1:0][KEY_W-1:0] ahead_key,
    input logic ahead_readback,
    input logic [KEY_W-1:0] ahead_readback_key,

    // Fill flag of the execution lane at S+8
    input logic exe_fill,

    // Lookup results at S+3
    output logic [1:0] result_hit,
    output logic [1:0][VALUE_W-1:0] result_index,

    // Capacity verdicts at S+9
    output reason_e [3:0] verdict,
    output logic exe_full,

    // Decision and free at L
    input logic accept,
    input logic free_valid,
    input logic [VALUE_W-1:0] free_index,
    input logic [KEY_W-1:0] free_key,

    // Rows the ledger writes at L
    output logic [1:0] write_valid,
    output logic [1:0][VALUE_W-1:0] write_index
);

  localparam int unsigned ROWS = (NUM_HANDLES / BUCKET_SLOTS > 2) ? NUM_HANDLES / BUCKET_SLOTS : 2;
  localparam int unsigned LAST = STAGE_LEDGER + 2;
  localparam int unsigned PLAN = STAGE_VERDICT;
  localparam int unsigned LEDGER = STAGE_LEDGER;
  localparam int unsigned ORDER = 0;
  localparam int unsigned EXEC = 1;
  localparam int unsigned RESERVE = (NUM_HANDLES >= 1024) ? 64 : NUM_HANDLES / 8;
  localparam int unsigned PARK_DEPTH = 8;
  localparam int unsigned LOAD_W = $clog2(PARK_DEPTH + 4);

  // Logical state of a key, as decided at L
  typedef struct packed {
    logic valid;
    logic hit;
    logic [VALUE_W-1:0] index;
    logic placed;
    loc_t loc;
  } logical_t;

  // Pipeline records, indexed by lane and stage
  logic [1:0][LAST:1] stage_valid;
  logic [1:0][LAST:1][KEY_W-1:0] stage_key;
  logic [LAST:1] stage_allocates;
  logic [LAST:PLAN] stage_fill;
  logical_t [1:0][2:1] stage_override;
  logical_t [1:0][LEDGER:3] stage_logic;
  track_t [1:0][LAST-1:3] stage_track;
  target_t [1:0][LAST:LEDGER] stage_plan;
  target_t [1:0][LAST:LEDGER] plan_next;
  logic [LEDGER:LEDGER] stage_exe_full;
  logic [1:0][LAST:LEDGER+1][VALUE_W-1:0] stage_value;
  logic [LAST:LEDGER+1] stage_free;

  // Pending changes sampled at S
  logical_t [1:0][2:1] pend;

  // Core
  logic [1:0] core_result_valid;
  logic [1:0] core_result_hit;
  logic [1:0] unused_result_expected;
  logic [1:0][VALUE_W-1:0] core_result_value;
  track_t [1:0] core_result_track;
  target_t [1:0] insert_target;
  logic [1:0][KEY_W-1:0] insert_key;
  logic [1:0][VALUE_W-1:0] insert_value;
  target_t remove_target;
  target_t remove_next;
  track_t remove_track;
  logic [SLOTS-1:0] unused_remove_occ;
  target_t [3:0] reserve;
  logic [1:0] busy_valid;
  row_t [1:0][WAYS-1:0] busy_rows;
  target_t [1:0] port_next;
  table_events_t events;
  logic [STASH_DEPTH-1:0] stash_valid;
  logic unused_chain_idle;
  logic [STASH_DEPTH-1:0][VALUE_W-1:0] unused_stash_value;
  logic [STASH_DEPTH-1:0][KEY_W-1:0] unused_stash_keys;
  logic [VALUE_W-1:0] unused_move_value;
  logic [PARK_DEPTH-1:0] parked;
  move_event_t move_next;
  logic [STASH_DEPTH-1:0] stash_valid_next;
  logic [PARK_DEPTH-1:0] parked_next;
  logic unused_chain_read;
  logic [1:0] unused_other_granted;
  logic [SIDX_W-1:0] unused_chain_read_sidx;

  // Free list
  logic [1:0][VALUE_W-1:0] head;
  logic [1:0] head_valid;
  logic pop_first;
  logic pop_second;
  logic push_valid;
  logic [COUNT_W-1:0] free_count;

  // Slot RAM writes that may still park a removal
  logic [2:0] write_cycle;
  logic [LOAD_W-1:0] write_load;
  logic place_room;
  logic move_room;

  szp_cuckoo_core #(
      .KEY_W(KEY_W),
      .VALUE_W(VALUE_W),
      .ROWS(ROWS),
      .LANES(2),
      .RESERVED(4),
      .BUSY(2),
      .CAM_DEPTH(PARK_DEPTH)
  ) u_core (
      .clk              (clk),
      .rst              (rst),
      .init_valid       (init_valid && 32'(init_index) < ROWS),
      .init_row         (init_index[$clog2(ROWS)-1:0]),
      .lane_valid       (look_valid),
      .lane_key         (look_key),
      .lane_take_other  ('0),
      .lane_other_key   ('0),
      .lane_expect      ('0),
      .ahead_valid      (ahead_valid),
      .ahead_key        (ahead_key),
      .ahead_other      ({1'b0, ahead_readback}),
      .ahead_other_key  ({KEY_W'(0), ahead_readback_key}),
      .other_granted    (unused_other_granted),
      .result_valid     (core_result_valid),
      .result_hit       (core_result_hit),
      .result_expected  (unused_result_expected),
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
      .chain_start_allow(1'b1),
      .chain_block      (!move_room),
      .events           (events),
      .stash_valid      (stash_valid),
      .stash_value      (unused_stash_value),
      .stash_keys       (unused_stash_keys),
      .chain_idle       (unused_chain_idle),
      .chain_read       (unused_chain_read),
      .chain_read_sidx  (unused_chain_read_sidx),
      .move_value       (unused_move_value),
      .parked           (parked),
      .move_next        (move_next),
      .stash_valid_next (stash_valid_next),
      .parked_next      (parked_next)
  );

  szp_lookup_freelist #(
      .NUM_HANDLES(NUM_HANDLES)
  ) u_freelist (
      .clk       (clk),
      .rst       (rst),
      .init_valid(init_valid && 32'(init_index) < NUM_HANDLES / 2),
      .init_row  (init_index[HANDLE_INDEX_W-2:0]),
      .head      (head),
      .head_valid(head_valid),
      .pop_first (pop_first),
      .pop_second(pop_second),
      .push_valid(push_valid),
      .push_index(free_index),
      .count     (free_count)
  );

  // Decisions of the slot at L
  logic ledger_exe_alloc;
  logic ledger_order_hit;
  logic [VALUE_W-1:0] ledger_order_index;
  logic ledger_order_need;
  logic [VALUE_W-1:0] ledger_order_new_index;
  logic ledger_free_match;
  logic ledger_drop;
  logic ledger_free;

  always_comb begin
    ledger_exe_alloc = stage_valid[EXEC][LEDGER] && stage_fill[LEDGER]
        && !stage_logic[EXEC][LEDGER].hit && !stage_exe_full[LEDGER];

    ledger_order_hit = stage_logic[ORDER][LEDGER].hit;
    ledger_order_index = stage_logic[ORDER][LEDGER].index;
    if (ledger_exe_alloc && stage_key[EXEC][LEDGER] == stage_key[ORDER][LEDGER]) begin
      ledger_order_hit   = 1'b1;
      ledger_order_index = head[0];
    end
    ledger_order_need = stage_valid[ORDER][LEDGER] && stage_allocates[LEDGER] && !ledger_order_hit;
    ledger_order_new_index = ledger_exe_alloc ? head[1] : head[0];

    // A free of the pair that an accepted order keeps is dropped
    ledger_free_match = stage_valid[EXEC][LEDGER] && free_key == stage_key[EXEC][LEDGER];
    ledger_drop = stage_valid[ORDER][LEDGER] && stage_allocates[LEDGER]
        && free_key == stage_key[ORDER][LEDGER];
    ledger_free = free_valid && ledger_free_match && !(accept && ledger_drop);

    pop_first = ledger_exe_alloc;
    pop_second = accept && ledger_order_need;
    push_valid = ledger_free;

    write_valid[ORDER] = stage_valid[ORDER][LEDGER] && (ledger_order_hit
        || (stage_allocates[LEDGER] && (ledger_exe_alloc ? head_valid[1] : head_valid[0])));
    write_index[ORDER] = ledger_order_hit ? ledger_order_index : ledger_order_new_index;
    write_valid[EXEC] = stage_valid[EXEC][LEDGER]
        && (stage_logic[EXEC][LEDGER].hit || ledger_exe_alloc);
    write_index[EXEC] = stage_logic[EXEC][LEDGER].hit ? stage_logic[EXEC][LEDGER].index : head[0];
  end

  // Apply the decisions at L to a record behind it
  function automatic logical_t follow(input logical_t state, input logic [KEY_W-1:0] key,
                                      input logic accepted, input logic freed);
    follow = state;
    if (ledger_exe_alloc && key == stage_key[EXEC][LEDGER]) begin
      follow = '{
          valid: 1'b1,
          hit: 1'b1,
          index: head[0],
          placed: 1'b1,
          loc:
          loc_of
          (
              stage_plan[EXEC][LEDGER].valid,
              stage_plan[EXEC][LEDGER].stash,
              stage_plan[EXEC][LEDGER].way,
              stage_plan[EXEC][LEDGER].pos,
              stage_plan[EXEC][LEDGER].sidx
          )
      };
    end
    if (freed && key == free_key) begin
      follow.valid = 1'b1;
      follow.hit   = 1'b0;
    end
    if (accepted && ledger_order_need && key == stage_key[ORDER][LEDGER]) begin
      follow = '{
          valid: 1'b1,
          hit: 1'b1,
          index: ledger_order_new_index,
          placed: 1'b1,
          loc:
          loc_of
          (
              stage_plan[ORDER][LEDGER].valid,
              stage_plan[ORDER][LEDGER].stash,
              stage_plan[ORDER][LEDGER].way,
              stage_plan[ORDER][LEDGER].pos,
              stage_plan[ORDER][LEDGER].sidx
          )
      };
    end
  endfunction

  // Carry records down the pipeline
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (rst) begin
        stage_valid[lane] <= '0;
      end else begin
        stage_valid[lane] <= {stage_valid[lane][LAST-1:1], look_valid[lane]};
      end
      stage_key[lane] <= {stage_key[lane][LAST-1:1], look_key[lane]};

      // Follow decisions before the snapshot is ready
      stage_override[lane][1] <= follow('0, look_key[lane], accept, ledger_free);
      stage_override[lane][2] <= follow(
          stage_override[lane][1], stage_key[lane][1], accept, ledger_free
      );

      // Follow decisions and table changes afterwards
      for (int unsigned stage = 3; stage < LEDGER; stage++) begin
        logical_t current;
        logical_t next;
        current = stage_logic[lane][stage];
        current.placed = 1'b0;
        next = follow(current, stage_key[lane][stage], accept, ledger_free);
        stage_logic[lane][stage+1] <= next;
        stage_track[lane][stage+1] <= track(stage_track[lane][stage], events);
        if (next.placed) stage_track[lane][stage+1].loc <= next.loc;
      end
      for (int unsigned stage = LEDGER; stage < LAST - 1; stage++) begin
        stage_track[lane][stage+1] <= track(stage_track[lane][stage], events);
      end
    end

    // Combine the snapshot at S+2
    for (int unsigned lane = 0; lane < 2; lane++) begin
      logical_t state;
      track_t   physical;
      state = '{
          valid: 1'b1,
          hit: core_result_hit[lane],
          index: core_result_value[lane],
          placed: 1'b0,
          loc: LOC_EMPTY
      };
      physical = core_result_track[lane];
      if (pend[lane][2].valid) begin
        state = pend[lane][2];
        if (state.placed) physical.loc = state.loc;
      end
      result_hit[lane]   <= core_result_valid[lane] && state.hit;
      result_index[lane] <= state.index;

      // Apply decisions made since S
      if (stage_override[lane][2].valid) begin
        state = stage_override[lane][2];
        if (state.placed) physical.loc = state.loc;
      end
      state.placed = 1'b0;
      state = follow(state, stage_key[lane][2], accept, ledger_free);
      if (state.placed) physical.loc = state.loc;
      stage_logic[lane][3] <= state;
      stage_track[lane][3] <= track(physical, events);
    end

    stage_allocates <= {stage_allocates[LAST-1:1], order_allocates};
    stage_fill[PLAN] <= exe_fill;
    stage_fill[LAST:PLAN+1] <= stage_fill[LAST-1:PLAN];
  end

  // Sample pending inserts and frees with the RAM read
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      logical_t state;
      state = '0;
      for (int unsigned stage = LAST; stage > LEDGER; stage--) begin
        if (stage_plan[EXEC][stage].valid && stage_key[EXEC][stage] == look_key[lane]) begin
          state = '{
              valid: 1'b1,
              hit: 1'b1,
              index: stage_value[EXEC][stage],
              placed: 1'b1,
              loc:
              loc_of
              (
                stage_plan[EXEC][stage].valid,
                stage_plan[EXEC][stage].stash,
                stage_plan[EXEC][stage].way,
                stage_plan[EXEC][stage].pos,
                stage_plan[EXEC][stage].sidx
              )
          };
        end
        if (stage_free[stage] && stage_key[EXEC][stage] == look_key[lane]) begin
          state.valid = 1'b1;
          state.hit = 1'b0;
          state.placed = 1'b0;
        end
        if (stage_plan[ORDER][stage].valid && stage_key[ORDER][stage] == look_key[lane]) begin
          state = '{
              valid: 1'b1,
              hit: 1'b1,
              index: stage_value[ORDER][stage],
              placed: 1'b1,
              loc:
              loc_of
              (
                stage_plan[ORDER][stage].valid,
                stage_plan[ORDER][stage].stash,
                stage_plan[ORDER][stage].way,
                stage_plan[ORDER][stage].pos,
                stage_plan[ORDER][stage].sidx
              )
          };
        end
      end
      pend[lane][1] <= state;
      pend[lane][2] <= pend[lane][1];
    end
  end

  // Budget the removals that can still park. A cycle that writes a slot RAM parks at most the one
  // removal of that cycle, so the parked removals and the cycles with a RAM write already planned
  // or announced must stay within the queue. Both lanes' new plans land in one cycle and take one
  // unit, and a chain step takes one more.
  always_comb begin
    write_cycle[0] = events.move.valid;
    write_cycle[1] = 1'b0;
    write_cycle[2] = 1'b0;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (stage_plan[lane][LAST].valid && !stage_plan[lane][LAST].stash) write_cycle[0] = 1'b1;
      if (stage_plan[lane][LEDGER+1].valid && !stage_plan[lane][LEDGER+1].stash) begin
        write_cycle[1] = 1'b1;
      end
      if (stage_plan[lane][LEDGER].valid && !stage_plan[lane][LEDGER].stash) begin
        write_cycle[2] = 1'b1;
      end
    end
    write_load = '0;
    for (int unsigned index = 0; index < PARK_DEPTH; index++) begin
      write_load = write_load + LOAD_W'(parked[index]);
    end
    for (int unsigned cycle = 0; cycle < 3; cycle++) begin
      write_load = write_load + LOAD_W'(write_cycle[cycle]);
    end
    place_room = 32'(write_load) < PARK_DEPTH;
    move_room  = 32'(write_load) + 1 < PARK_DEPTH;
  end

  // Plan inserts at S+9, execution lane first
  table_events_t plan_events;
  track_t [1:0] plan_track;
  logic [1:0][SLOTS-1:0] plan_free;
  logic [1:0][STASH_DEPTH-1:0] plan_stash;
  logic [STASH_DEPTH-1:0] plan_claimed;
  target_t [1:0] plan_target;
  logic exe_need;
  logic exe_fits;
  logic exe_full_formed;
  logic exe_full_early;
  logic [3:0] order_need;
  logic ahead_exe_match_exe;
  logic ahead_exe_match_order;
  logic ahead_order_match_order;
  logic own_match;
  logic ahead_order_need;
  logic ahead_order_stash;
  logic [STASH_DEPTH-1:0] later_claimed;
  logic [SLOTS-1:0] exe_pick;
  logic [SLOTS-1:0] order_free;
  logic exe_take_ram;
  logic exe_take_stash;
  logic order_room;
  logic order_stash_room;

  logic [2:0] plan_start;

  // Pick a free position in the bucket with more free positions. A tie and the first position
  // tried follow the rotating start, so new pairs spread over the slot RAMs.
  function automatic logic [SLOTS-1:0] pick_slot(input logic [SLOTS-1:0] free,
                                                 input logic [2:0] start);
    logic [WAYS-1:0][2:0] room;
    logic way;
    logic [BUCKET_SLOTS-1:0] bucket;
    logic [1:0] pos;
    for (int unsigned side = 0; side < WAYS; side++) begin
      room[side] = '0;
      for (int unsigned offset = 0; offset < BUCKET_SLOTS; offset++) begin
        room[side] = room[side] + 3'(free[side*BUCKET_SLOTS+offset]);
      end
    end
    way = start[2];
    if (room[1] > room[0]) way = 1'b1;
    if (room[0] > room[1]) way = 1'b0;
    bucket = way ? free[2*BUCKET_SLOTS-1:BUCKET_SLOTS] : free[BUCKET_SLOTS-1:0];
    pos = start[1:0];
    for (int offset = BUCKET_SLOTS - 1; offset >= 0; offset--) begin
      if (bucket[start[1:0]+2'(offset)]) pos = start[1:0] + 2'(offset);
    end
    pick_slot = '0;
    if (|free) pick_slot[{way, pos}] = 1'b1;
  endfunction

  function automatic target_t place_target(input logic [SLOTS-1:0] pick,
                                           input logic [STASH_DEPTH-1:0] stash,
                                           input row_t [WAYS-1:0] rows);
    place_target = '0;
    if (|pick) begin
      place_target.valid = 1'b1;
      for (int slot = SLOTS - 1; slot >= 0; slot--) begin
        if (pick[slot]) begin
          place_target.way = slot[2];
          place_target.pos = slot[1:0];
          place_target.row = rows[slot[2]];
        end
      end
    end else if (|stash) begin
      place_target.valid = 1'b1;
      place_target.stash = 1'b1;
      for (int sidx = STASH_DEPTH - 1; sidx >= 0; sidx--) begin
        if (stash[sidx]) place_target.sidx = SIDX_W'(sidx);
      end
    end
  endfunction

  always_comb begin
    // Leave out this cycle's removal, which frees a position a cycle later for the plans, so the
    // removal target's path ends before the full flag and the verdict
    plan_events = events;
    plan_events.remove.valid = 1'b0;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      plan_track[lane] = track(stage_track[lane][PLAN], plan_events);
      plan_free[lane]  = place_room ? ~plan_track[lane].occ : '0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        for (int unsigned stage = LEDGER; stage < LAST; stage++) begin
          for (int unsigned other = 0; other < 2; other++) begin
            if (target_hits(
                    stage_plan[other][stage], slot[2], slot[1:0], plan_track[lane].rows[slot[2]]
                )) begin
              plan_free[lane][slot] = 1'b0;
            end
          end
        end
      end
    end

    plan_claimed = '0;
    later_claimed = stash_valid;
    for (int unsigned stage = LEDGER; stage <= LAST; stage++) begin
      for (int unsigned other = 0; other < 2; other++) begin
        if (stage_plan[other][stage].valid && stage_plan[other][stage].stash) begin
          plan_claimed[stage_plan[other][stage].sidx] = 1'b1;
          if (stage > LEDGER) later_claimed[stage_plan[other][stage].sidx] = 1'b1;
        end
      end
    end
    plan_stash[EXEC] = ~stash_valid & ~plan_claimed;
    order_free = plan_free[ORDER];

    // Records one ahead
    ahead_exe_match_exe = stage_valid[EXEC][LEDGER]
        && stage_key[EXEC][LEDGER] == stage_key[EXEC][PLAN];
    ahead_exe_match_order = stage_valid[EXEC][LEDGER]
        && stage_key[EXEC][LEDGER] == stage_key[ORDER][PLAN];
    ahead_order_match_order = stage_valid[ORDER][LEDGER]
        && stage_key[ORDER][LEDGER] == stage_key[ORDER][PLAN];
    ahead_order_need = ledger_order_need;
    // The order one ahead may itself have taken the entry of an accepted order
    ahead_order_stash = stage_plan[ORDER][LEDGER].valid && stage_plan[ORDER][LEDGER].stash
        && !later_claimed[stage_plan[ORDER][LEDGER].sidx];

    // Execution lane, assuming the order one ahead is accepted
    exe_need = stage_valid[EXEC][PLAN] && stage_fill[PLAN]
        && ((!stage_logic[EXEC][PLAN].hit && !(ledger_exe_alloc && ahead_exe_match_exe))
        || ahead_exe_match_exe);
    exe_pick = pick_slot(plan_free[EXEC], plan_start);
    plan_target[EXEC] = place_target(exe_pick, plan_stash[EXEC], plan_track[EXEC].rows);
    exe_fits = plan_target[EXEC].valid
        && 32'(free_count) >= 1 + 32'(ledger_exe_alloc) + 32'(ahead_order_need);
    exe_full_formed = exe_need && !exe_fits;
    exe_full = exe_full_early;
    plan_target[EXEC].valid = plan_target[EXEC].valid && exe_need && !exe_full;

    // Order lane, after the execution lane's plan
    if (plan_target[EXEC].valid && !plan_target[EXEC].stash) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (slot_of(plan_target[EXEC].way, plan_target[EXEC].pos) == slot) begin
          plan_free[ORDER][slot] = 1'b0;
        end
      end
    end
    plan_stash[ORDER] = plan_stash[EXEC];
    if (plan_target[EXEC].valid && plan_target[EXEC].stash) begin
      plan_stash[ORDER][plan_target[EXEC].sidx] = 1'b0;
    end
    plan_target[ORDER] = place_target(pick_slot(plan_free[ORDER], plan_start), plan_stash[ORDER],
                                      plan_track[ORDER].rows);
    if (!plan_target[ORDER].valid && ahead_order_stash) begin
      // Take the entry of the order one ahead, which is free only if that order is rejected
      plan_target[ORDER].valid = 1'b1;
      plan_target[ORDER].stash = 1'b1;
      plan_target[ORDER].sidx  = stage_plan[ORDER][LEDGER].sidx;
    end

    // Room left for the order lane, formed without encoding the execution lane's pick
    exe_take_ram = plan_target[EXEC].valid && (|plan_free[EXEC]);
    exe_take_stash = plan_target[EXEC].valid && !(|plan_free[EXEC]);
    order_room = |(order_free & ~(exe_take_ram ? exe_pick : '0));
    order_stash_room = exe_take_stash ? (plan_stash[EXEC] & (plan_stash[EXEC] - 1'b1)) != '0
        : |plan_stash[EXEC];

    own_match = stage_valid[EXEC][PLAN] && stage_fill[PLAN]
        && stage_key[EXEC][PLAN] == stage_key[ORDER][PLAN];
    for (int unsigned combination = 0; combination < 4; combination++) begin
      logic ahead_accepted;
      logic [31:0] ahead_count;
      logic counted;
      logic fits;
      ahead_accepted = combination[0];
      order_need[combination] = stage_valid[ORDER][PLAN] && stage_allocates[PLAN]
          && !(own_match && !exe_full)
          && ((!stage_logic[ORDER][PLAN].hit && !(ledger_exe_alloc && ahead_exe_match_order)
          && !(ahead_accepted && ahead_order_need && ahead_order_match_order))
          || ahead_exe_match_order);
      ahead_count = 32'(ledger_exe_alloc) + 32'(ahead_accepted && ahead_order_need);

      // Compare both counts and pick late, because the execution lane's plan arrives last
      if (plan_target[EXEC].valid) begin
        counted = 32'(free_count) > RESERVE + ahead_count + 1;
      end else begin
        counted = 32'(free_count) > RESERVE + ahead_count;
      end
      fits = order_room || order_stash_room || (!ahead_accepted && ahead_order_stash);
      verdict[combination] = (order_need[combination] && !(counted && fits))
          ? REASON_CAPACITY_POSITIONS : REASON_NONE;
    end
    plan_target[ORDER].valid = plan_target[ORDER].valid && (|order_need);
  end

  // Form the execution lane's full flag at S+8 from the state that S+9 will find, so that the
  // flag leaves a register. Every term is the next value of the one used at S+9: the records
  // one ahead are followed through this cycle's decisions at L, and the table through the
  // plans of the slot one ahead, the chain move decided now and the parked removals.
  logic early_hit;
  logic [1:0] early_ahead_hit;
  table_events_t early_events;
  logic [SLOTS-1:0] early_occ;
  logic early_exe_alloc;
  logic early_order_need;
  logic early_match;
  logic early_need;
  logic [31:0] early_count;
  logic [STASH_DEPTH-1:0] early_stash;
  logic [2:0] early_cycle;
  logic [LOAD_W-1:0] early_load;
  logic [SLOTS-1:0] early_free;

  always_comb begin
    // Only the hit and the occupancy are needed of these
    /* verilator lint_off UNUSEDSIGNAL */
    logical_t current;
    logical_t followed;
    track_t tracked;
    /* verilator lint_on UNUSEDSIGNAL */

    // Records at S+9 and L
    current = stage_logic[EXEC][PLAN-1];
    current.placed = 1'b0;
    followed = follow(current, stage_key[EXEC][PLAN-1], accept, ledger_free);
    early_hit = followed.hit;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      current = stage_logic[lane][PLAN];
      current.placed = 1'b0;
      followed = follow(current, stage_key[lane][PLAN], accept, ledger_free);
      early_ahead_hit[lane] = followed.hit;
    end
    early_exe_alloc = stage_valid[EXEC][PLAN] && stage_fill[PLAN] && !early_ahead_hit[EXEC]
        && !exe_full_early;
    early_order_need = stage_valid[ORDER][PLAN] && stage_allocates[PLAN]
        && !(early_ahead_hit[ORDER]
        || (early_exe_alloc && stage_key[EXEC][PLAN] == stage_key[ORDER][PLAN]));
    early_match = stage_valid[EXEC][PLAN] && stage_key[EXEC][PLAN] == stage_key[EXEC][PLAN-1];
    early_need = stage_valid[EXEC][PLAN-1] && exe_fill
        && ((!early_hit && !(early_exe_alloc && early_match)) || early_match);
    early_count = 32'(free_count) - 32'(pop_first) - 32'(pop_second) + 32'(push_valid);

    // Free stash entries
    early_stash = stash_valid_next;
    for (int unsigned stage = LEDGER; stage <= LAST; stage++) begin
      for (int unsigned other = 0; other < 2; other++) begin
        if (plan_next[other][stage].valid && plan_next[other][stage].stash) begin
          early_stash[plan_next[other][stage].sidx] = 1'b1;
        end
      end
    end
    early_stash = ~early_stash;

    // Table changes of the next cycle that reach the buckets, without its removal
    early_events = '0;
    early_events.move = move_next;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      early_events.write[lane].valid = plan_next[lane][LAST].valid && !plan_next[lane][LAST].stash;
      early_events.write[lane].way = plan_next[lane][LAST].way;
      early_events.write[lane].pos = plan_next[lane][LAST].pos;
      early_events.write[lane].row = plan_next[lane][LAST].row;
    end
    tracked = track(track(stage_track[EXEC][PLAN-1], events), early_events);
    early_occ = tracked.occ;

    // Budget of the next cycle
    early_cycle[0] = move_next.valid;
    early_cycle[1] = 1'b0;
    early_cycle[2] = 1'b0;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (plan_next[lane][LAST].valid && !plan_next[lane][LAST].stash) early_cycle[0] = 1'b1;
      if (plan_next[lane][LEDGER+1].valid && !plan_next[lane][LEDGER+1].stash) begin
        early_cycle[1] = 1'b1;
      end
      if (plan_next[lane][LEDGER].valid && !plan_next[lane][LEDGER].stash) begin
        early_cycle[2] = 1'b1;
      end
    end
    early_load = '0;
    for (int unsigned index = 0; index < PARK_DEPTH; index++) begin
      early_load = early_load + LOAD_W'(parked_next[index]);
    end
    for (int unsigned cycle = 0; cycle < 3; cycle++) begin
      early_load = early_load + LOAD_W'(early_cycle[cycle]);
    end

    // Free positions left by the plans ahead
    early_free = (32'(early_load) < PARK_DEPTH) ? ~early_occ : '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned stage = LEDGER; stage < LAST; stage++) begin
        for (int unsigned other = 0; other < 2; other++) begin
          if (target_hits(
                  plan_next[other][stage], slot[2], slot[1:0], stage_track[EXEC][PLAN-1].rows[slot[2]]
              )) begin
            early_free[slot] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      exe_full_early <= 1'b0;
    end else begin
      exe_full_early <= early_need && !((|early_free || |early_stash)
          && early_count >= 1 + 32'(early_exe_alloc) + 32'(early_order_need));
    end
  end

  // Advance the start position with every new placement
  always_ff @(posedge clk) begin
    if (rst) plan_start <= '0;
    else if (plan_target[EXEC].valid || plan_target[ORDER].valid) plan_start <= plan_start + 3'd1;
  end

  // Keep plans and allocations
  always_comb begin
    plan_next[EXEC][LEDGER] = plan_target[EXEC];
    plan_next[ORDER][LEDGER] = plan_target[ORDER];
    plan_next[EXEC][LEDGER+1] = stage_plan[EXEC][LEDGER];
    plan_next[EXEC][LEDGER+1].valid = ledger_exe_alloc && !ledger_free;
    plan_next[ORDER][LEDGER+1] = stage_plan[ORDER][LEDGER];
    plan_next[ORDER][LEDGER+1].valid = accept && ledger_order_need;
    plan_next[EXEC][LAST] = stage_plan[EXEC][LAST-1];
    plan_next[ORDER][LAST] = stage_plan[ORDER][LAST-1];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      stage_plan <= '0;
      stage_free <= '0;
    end else begin
      stage_plan <= plan_next;
      stage_free[LEDGER+1] <= ledger_free && !ledger_exe_alloc;
      stage_free[LAST] <= stage_free[LAST-1];
    end
    stage_exe_full[LEDGER] <= exe_full;
    stage_value[EXEC][LEDGER+1] <= head[0];
    stage_value[ORDER][LEDGER+1] <= ledger_order_new_index;
    stage_value[EXEC][LAST] <= stage_value[EXEC][LAST-1];
    stage_value[ORDER][LAST] <= stage_value[ORDER][LAST-1];
  end

  // Write inserts and the free at L+2
  always_comb begin
    insert_target[EXEC] = stage_plan[EXEC][LAST];
    insert_key[EXEC] = stage_key[EXEC][LAST];
    insert_value[EXEC] = stage_value[EXEC][LAST];
    insert_target[ORDER] = stage_plan[ORDER][LAST];
    insert_key[ORDER] = stage_key[ORDER][LAST];
    insert_value[ORDER] = stage_value[ORDER][LAST];
  end

  // Locate the free a cycle early so the removal leaves a register
  always_comb begin
    remove_track = track(stage_track[EXEC][LAST-1], events);
    remove_next  = '0;
    if (stage_free[LAST-1] && remove_track.loc.kind != LOC_NONE) begin
      remove_next.valid = 1'b1;
      remove_next.stash = remove_track.loc.kind == LOC_STASH;
      remove_next.way   = remove_track.loc.way;
      remove_next.pos   = remove_track.loc.pos;
      remove_next.row   = remove_track.rows[remove_track.loc.way];
      remove_next.sidx  = remove_track.loc.sidx;
    end
  end

  assign unused_remove_occ = remove_track.occ;

  always_ff @(posedge clk) begin
    if (rst) begin
      remove_target <= '0;
    end else begin
      remove_target <= remove_next;
    end
  end

  // Tell the chain what to leave alone
  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      reserve[2*lane]   = stage_plan[lane][LEDGER];
      reserve[2*lane+1] = stage_plan[lane][LEDGER+1];
      busy_valid[lane]  = stage_valid[lane][PLAN];
      busy_rows[lane]   = stage_track[lane][PLAN].rows;
      port_next[lane]   = stage_plan[lane][LEDGER+1];
    end
  end

endmodule
