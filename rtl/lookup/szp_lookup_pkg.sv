// Lookup table types and hashes

package szp_lookup_pkg;

  // Table geometry shared by the three cuckoo tables
  localparam int unsigned WAYS = 2;
  localparam int unsigned BUCKET_SLOTS = 4;
  localparam int unsigned SLOTS = WAYS * BUCKET_SLOTS;
  localparam int unsigned STASH_DEPTH = 4;
  localparam int unsigned SIDX_W = 2;
  localparam int unsigned ROW_MAX_W = 16;
  localparam int unsigned HASH_KEY_W = 96;

  // Where a key sits
  localparam logic [1:0] LOC_NONE = 2'd0;
  localparam logic [1:0] LOC_RAM = 2'd1;
  localparam logic [1:0] LOC_STASH = 2'd2;

  typedef logic [ROW_MAX_W-1:0] row_t;

  typedef struct packed {
    logic [1:0] kind;
    logic way;
    logic [1:0] pos;
    logic [SIDX_W-1:0] sidx;
  } loc_t;

  // A position in the RAMs or the stash
  typedef struct packed {
    logic valid;
    logic stash;
    logic way;
    logic [1:0] pos;
    row_t row;
    logic [SIDX_W-1:0] sidx;
  } target_t;

  // A record's view of its two buckets and of its own key
  typedef struct packed {
    row_t [WAYS-1:0] rows;
    logic [SLOTS-1:0] occ;
    loc_t loc;
  } track_t;

  // Table changes of one cycle, applied in field order: move, writes, removals
  typedef struct packed {
    logic valid;
    logic swap;
    logic way;
    logic [1:0] pos;
    row_t row;
    logic [SIDX_W-1:0] sidx;
  } move_event_t;

  typedef struct packed {
    logic valid;
    logic way;
    logic [1:0] pos;
    row_t row;
  } write_event_t;

  typedef struct packed {
    logic valid;
    logic [SIDX_W-1:0] sidx;
  } stash_event_t;

  typedef struct packed {
    move_event_t move;
    write_event_t [1:0] write;
    write_event_t remove;
    stash_event_t stash_remove;
  } table_events_t;

  localparam loc_t LOC_EMPTY = '{kind: LOC_NONE, way: 1'b0, pos: 2'd0, sidx: '0};

  function automatic logic [31:0] rotate_left(input logic [31:0] value, input int unsigned amount);
    rotate_left = (value << amount) | (value >> (32 - amount));
  endfunction

  // Spread one key word before folding
  function automatic logic [31:0] spread(input logic [31:0] value, input int unsigned first,
                                         input int unsigned second, input int unsigned third);
    logic [31:0] mix;
    mix = value ^ (value << first);
    mix = mix ^ (mix >> second);
    spread = mix ^ (mix << third);
  endfunction

  // One nonlinear round
  function automatic logic [31:0] churn(input logic [31:0] value, input int unsigned low,
                                        input int unsigned high, input int unsigned left,
                                        input int unsigned right);
    logic [31:0] mix;
    mix   = value ^ (~rotate_left(value, low) & rotate_left(value, high));
    mix   = mix ^ (mix << left);
    churn = mix ^ (mix >> right);
  endfunction

  // Each word is spread on its own before the fold, and the rounds are nonlinear, because a
  // linear hash maps structured keys (account times instrument, say) onto a fraction of the rows.
  function automatic logic [31:0] hash_way0(input logic [HASH_KEY_W-1:0] key);
    logic [31:0] mix;
    mix = spread(key[31:0] ^ 32'h9E37_79B9, 13, 17, 5) ^
        rotate_left(spread(key[63:32] ^ 32'h7F4A_7C15, 7, 9, 8), 11) ^
        rotate_left(spread(key[95:64] ^ 32'h94D0_49BB, 5, 13, 11), 22);
    mix = churn(mix, 1, 2, 13, 17);
    mix = churn(mix, 5, 9, 5, 16);
    hash_way0 = churn(mix, 3, 14, 7, 11);
  endfunction

  function automatic logic [31:0] hash_way1(input logic [HASH_KEY_W-1:0] key);
    logic [31:0] mix;
    mix = rotate_left(spread(key[31:0] ^ 32'h85EB_CA6B, 7, 9, 8), 16) ^
        rotate_left(spread(key[63:32] ^ 32'hC2B2_AE35, 5, 13, 11), 3) ^
        rotate_left(spread(key[95:64] ^ 32'h27D4_EB2F, 13, 17, 5), 27);
    mix = churn(mix, 2, 7, 7, 9);
    mix = churn(mix, 1, 11, 8, 13);
    hash_way1 = churn(mix, 4, 13, 5, 16);
  endfunction

  // Slot index of a position
  function automatic int unsigned slot_of(input logic way, input logic [1:0] pos);
    slot_of = 32'({way, pos});
  endfunction

  // Follow one cycle of table changes
  function automatic track_t track(input track_t state, input table_events_t events);
    track_t next;
    loc_t loc;
    logic [SLOTS-1:0] moved;
    logic [SLOTS-1:0] written;
    logic [SLOTS-1:0] removed;

    next = state;
    moved = '0;
    written = '0;
    removed = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      logic way;
      logic [1:0] pos;
      way = slot[2];
      pos = slot[1:0];
      moved[slot] = events.move.valid && events.move.way == way && events.move.pos == pos
          && events.move.row == state.rows[way];
      for (int unsigned port = 0; port < 2; port++) begin
        if (events.write[port].valid && events.write[port].way == way
            && events.write[port].pos == pos && events.write[port].row == state.rows[way]) begin
          written[slot] = 1'b1;
        end
      end
      removed[slot] = events.remove.valid && events.remove.way == way
          && events.remove.pos == pos && events.remove.row == state.rows[way];
    end
    next.occ = (state.occ | moved | written) & ~removed;

    // Follow a chain move first
    loc = state.loc;
    if (events.move.valid) begin
      if (loc.kind == LOC_STASH && loc.sidx == events.move.sidx) begin
        loc.kind = LOC_RAM;
        loc.way  = events.move.way;
        loc.pos  = events.move.pos;
      end else if (loc.kind == LOC_RAM && events.move.swap && moved[slot_of(
              loc.way, loc.pos
          )]) begin
        loc.kind = LOC_STASH;
        loc.sidx = events.move.sidx;
      end
    end

    // Then removals
    if (loc.kind == LOC_RAM && removed[slot_of(loc.way, loc.pos)]) begin
      loc = LOC_EMPTY;
    end
    if (loc.kind == LOC_STASH && events.stash_remove.valid
        && events.stash_remove.sidx == loc.sidx) begin
      loc = LOC_EMPTY;
    end
    next.loc = loc;
    track = next;
  endfunction

  // Whether two targets name the same place
  function automatic logic target_same(input target_t first, input target_t second);
    target_same = first.valid && second.valid && first.stash == second.stash
        && (first.stash ? first.sidx == second.sidx
            : first.way == second.way && first.pos == second.pos && first.row == second.row);
  endfunction

  // Whether a target names the given RAM position
  function automatic logic target_hits(input target_t target, input logic way,
                                       input logic [1:0] pos, input row_t row);
    target_hits =
        target_same(target, '{valid: 1'b1, stash: 1'b0, way: way, pos: pos, row: row, sidx: '0});
  endfunction

  // Follow a target through one cycle's chain move
  function automatic target_t follow_move(input target_t target, input move_event_t move);
    follow_move = target;
    if (target.valid && move.valid) begin
      if (target.stash && target.sidx == move.sidx) begin
        follow_move.stash = 1'b0;
        follow_move.way   = move.way;
        follow_move.pos   = move.pos;
        follow_move.row   = move.row;
      end else if (!target.stash && move.swap && target.way == move.way && target.pos == move.pos
                   && target.row == move.row) begin
        follow_move.stash = 1'b1;
        follow_move.sidx  = move.sidx;
      end
    end
  endfunction

  // Location of a target
  function automatic loc_t loc_of(input logic valid, input logic stash, input logic way,
                                  input logic [1:0] pos, input logic [SIDX_W-1:0] sidx);
    loc_of = '{kind: stash ? LOC_STASH : LOC_RAM, way: way, pos: pos, sidx: sidx};
    if (!valid) loc_of = LOC_EMPTY;
  endfunction

endpackage
