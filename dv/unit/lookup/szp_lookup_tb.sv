// Lookup unit testbench

module szp_lookup_tb
  import szp_pkg::*;
#(
    parameter int unsigned NUM_INSTRUMENTS = 4,
    parameter int unsigned NUM_HANDLES = 8
);

  localparam int unsigned SESSIONS = 4;
  localparam int unsigned RING = 32;
  localparam int unsigned INIT_CYCLES = NUM_HANDLES + 4;
  localparam int unsigned RESERVE = (NUM_HANDLES >= 1024) ? 64 : NUM_HANDLES / 8;
  localparam int unsigned INSTR_ROWS = (NUM_INSTRUMENTS / 4 > 2) ? NUM_INSTRUMENTS / 4 : 2;
  localparam int unsigned HANDLE_ROWS = (NUM_HANDLES / 4 > 2) ? NUM_HANDLES / 4 : 2;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic init_busy;

  always #5 clk = ~clk;

  szp_slot_if slot (clk);
  szp_ledger_if ledger (clk);
  szp_order_ctx_if order_ctx (clk);
  szp_exec_delta_if exec_delta (clk);
  szp_hash_update_if hash_update (clk);
  szp_cmd_if cmd (clk);
  szp_lookup_if lookup (clk);

  szp_lookup #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_HANDLES(NUM_HANDLES)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .slot       (slot),
      .ledger     (ledger),
      .order_ctx  (order_ctx),
      .exec_delta (exec_delta),
      .hash_update(hash_update),
      .cmd        (cmd),
      .lookup     (lookup),
      .init_busy  (init_busy)
  );

  // ---------------------------------------------------------------------------------------
  // Row hashes of the design, rewritten here only to build colliding keys
  function automatic bit [31:0] rotl(bit [31:0] value, int amount);
    return (value << amount) | (value >> (32 - amount));
  endfunction

  function automatic bit [31:0] spread(bit [31:0] value, int first, int second, int third);
    value ^= value << first;
    value ^= value >> second;
    return value ^ (value << third);
  endfunction

  function automatic bit [31:0] churn(bit [31:0] value, int low, int high, int left, int right);
    value ^= ~rotl(value, low) & rotl(value, high);
    value ^= value << left;
    return value ^ (value >> right);
  endfunction

  function automatic int unsigned spec_row(bit [95:0] key, int way, int unsigned rows);
    bit [31:0] m;
    if (way == 0) begin
      m = spread(key[31:0] ^ 32'h9E3779B9, 13, 17, 5) ^
          rotl(spread(key[63:32] ^ 32'h7F4A7C15, 7, 9, 8), 11) ^
          rotl(spread(key[95:64] ^ 32'h94D049BB, 5, 13, 11), 22);
      m = churn(churn(churn(m, 1, 2, 13, 17), 5, 9, 5, 16), 3, 14, 7, 11);
    end else begin
      m = rotl(spread(key[31:0] ^ 32'h85EBCA6B, 7, 9, 8), 16) ^
          rotl(spread(key[63:32] ^ 32'hC2B2AE35, 5, 13, 11), 3) ^
          rotl(spread(key[95:64] ^ 32'h27D4EB2F, 13, 17, 5), 27);
      m = churn(churn(churn(m, 2, 7, 7, 9), 1, 11, 8, 13), 4, 13, 5, 16);
    end
    return m % rows;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Reference model
  typedef bit [65:0] coid_key_t;
  typedef bit [47:0] pair_t;

  typedef struct packed {
    bit [15:0] handle;
    bit [7:0]  generation;
  } handle_gen_t;

  handle_gen_t coid_model[coid_key_t];
  int unsigned pair_model[pair_t];
  pair_t index_owner[int unsigned];
  bit [15:0] instr_model[bit [31:0]];

  // Order table stand-in
  bit order_live[int unsigned];
  coid_key_t order_key[int unsigned];
  bit [7:0] order_generation[int unsigned];
  longint order_birth[int unsigned];
  int unsigned fresh_handle;
  int unsigned handle_fifo[$];

  typedef struct {
    bit slot_valid;
    bit [1:0] session;
    bit ord_valid;
    reason_e ord_reason;
    bit [7:0] ord_type;
    bit gate_cancel;
    bit [63:0] coid;
    bit [15:0] account;
    bit [31:0] instrument;
    bit exe_valid;
    reason_e exe_reason;
    bit [15:0] exe_account;
    bit [31:0] exe_instrument;
    bit fill;
    bit end_valid;
    int unsigned end_handle;
    bit free_request;
    // Expected lookup results, from the model at S
    bit exp_instr_hit;
    bit [15:0] exp_instr_index;
    bit exp_coid_hit;
    handle_gen_t exp_coid;
    bit exp_ord_ai_hit;
    int unsigned exp_ord_ai_index;
    bit exp_exe_ai_hit;
    int unsigned exp_exe_ai_index;
    // Predicted and seen verdicts
    reason_e exp_reason[4];
    bit exp_exe_full;
    reason_e seen_reason[4];
    bit seen_exe_full;
    bit accept;
    int accept_mode;
    bit late_delete;
    bit [15:0] late_handle;
    bit [7:0] late_generation;
    coid_key_t late_key;
    bit silent_end;
    int unsigned silent_handle;
    bit want_free;
    bit fresh_ord;
    bit fresh_exe;
  } slot_t;

  slot_t ring[RING];

  // Scripted slots for directed sequences
  typedef struct {
    bit [1:0] session;
    bit ord_valid;
    bit [7:0] ord_type;
    bit [63:0] coid;
    pair_t pair;
    int accept_mode;
    bit exe_valid;
    pair_t exe_pair;
    bit fill;
    bit delete_valid;
    bit [15:0] delete_handle;
    bit [7:0] delete_generation;
    coid_key_t delete_key;
    bit silent_end;
    int unsigned silent_handle;
  } plan_t;

  plan_t plan_queue[$];
  bit random_traffic;

  function automatic slot_t empty_slot();
    slot_t s;
    s.slot_valid = 0;
    s.session = 0;
    s.ord_valid = 0;
    s.ord_reason = REASON_NONE;
    s.ord_type = 0;
    s.gate_cancel = 0;
    s.coid = 0;
    s.account = 0;
    s.instrument = 0;
    s.exe_valid = 0;
    s.exe_reason = REASON_NONE;
    s.exe_account = 0;
    s.exe_instrument = 0;
    s.fill = 0;
    s.end_valid = 0;
    s.end_handle = 0;
    s.free_request = 0;
    s.exp_instr_hit = 0;
    s.exp_instr_index = 0;
    s.exp_coid_hit = 0;
    s.exp_coid = '0;
    s.exp_ord_ai_hit = 0;
    s.exp_ord_ai_index = 0;
    s.exp_exe_ai_hit = 0;
    s.exp_exe_ai_index = 0;
    for (int combination = 0; combination < 4; combination++) begin
      s.exp_reason[combination]  = REASON_NONE;
      s.seen_reason[combination] = REASON_NONE;
    end
    s.exp_exe_full = 0;
    s.seen_exe_full = 0;
    s.accept = 0;
    s.accept_mode = 0;
    s.late_delete = 0;
    s.late_handle = 0;
    s.late_generation = 0;
    s.late_key = 0;
    s.silent_end = 0;
    s.silent_handle = 0;
    s.want_free = 0;
    s.fresh_ord = 0;
    s.fresh_exe = 0;
    return s;
  endfunction
  longint cycle;
  longint reset_cycle;
  int unsigned errors;
  bit prev_accept[2];
  longint last_order[SESSIONS];
  longint last_exe[SESSIONS];

  // Coverage of the corner cases
  int unsigned cover_stash_lookups;
  int unsigned cover_move_lookups;
  int unsigned cover_race;
  int unsigned cover_inplace;
  int unsigned cover_capacity_positions;
  int unsigned cover_capacity_coid;
  int unsigned seen_capacity_coid;
  int unsigned allowed_capacity_coid;
  longint delete_cycles[$];
  int unsigned cover_exe_full;
  int unsigned cover_combination_split;
  int unsigned cover_stale_delete;
  int unsigned cover_reused_delete;
  int unsigned cover_reissued_delete;
  int unsigned cover_retry_removals;
  int unsigned cover_held_moves;
  int unsigned cover_victim_lookups;
  int unsigned cover_decide_lookups;
  int unsigned cover_first_cycle_requests;
  int unsigned moves[3];
  int unsigned stash_peak[3];
  int unsigned parked_peak;
  int unsigned load_peak;
  int unsigned cover_parks;
  int unsigned cover_budget_denials;
  int unsigned pair_parked_peak;
  int unsigned pair_load_peak;
  int unsigned pair_parks;
  int unsigned pair_budget_denials;
  int unsigned allowed_capacity_positions;
  int unsigned allowed_exe_full;
  int unsigned pair_quiet_run;
  int unsigned pair_frees_since_quiet;

  // Pair churn on one slot RAM
  int unsigned park_phase;
  longint park_next[SESSIONS];
  pair_t park_held[$];
  pair_t park_recent[$];
  pair_t park_sweep[$];
  bit park_freed[pair_t];
  longint pair_freed_at[pair_t];
  int unsigned rows_refusals;
  bit park_row_used[int unsigned];
  int unsigned park_target;
  int unsigned park_frees;
  int unsigned park_inserts;
  int unsigned park_stale_lookups;
  bit [63:0] park_coid;

  // Pairs pinned to way 0, position 0 of their bucket
  localparam int unsigned PIN_BUCKETS = 128;
  localparam int unsigned PIN_KEYS = 5;
  bit park_pinned;
  int unsigned pin_way1_row;
  int unsigned pin_anchor_row;
  int unsigned pin_rows[PIN_BUCKETS];
  pair_t pin_anchors[$];
  pair_t pin_pool[PIN_BUCKETS][$];
  pair_t pin_setup[$];
  pair_t pin_release[$];
  int unsigned pin_slot[pair_t];

  int unsigned deletes_sent;
  int unsigned lookups_checked;
  int unsigned commands_done;

  // Scenario knobs
  string scenario;
  longint run_cycles;
  int unsigned seed;
  int unsigned pool_coid;
  int unsigned pool_pair_accounts;
  int unsigned pool_pair_instruments;
  int unsigned pool_instruments;
  int unsigned extra_instruments;
  int unsigned order_percent;
  int unsigned exe_percent;
  int unsigned garbage_percent;
  int unsigned accept_percent;
  int unsigned end_percent;
  int unsigned free_percent;
  int unsigned silent_percent;
  int unsigned phantom_percent;
  int unsigned reissue_percent;
  int unsigned late_percent;
  int unsigned delay_percent;
  int unsigned fill_percent;
  int unsigned reset_count;
  bit send_deletes;
  bit [31:0] instrument_ids[$];
  pair_t pair_pool[$];

  task automatic error(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
    if (errors > 20) begin
      $display("ERROR too many errors, stopping");
      $finish;
    end
  endtask

  function automatic int unsigned random_below(int unsigned limit);
    return (limit == 0) ? 0 : $urandom() % limit;
  endfunction

  function automatic bit chance(int unsigned percent);
    return random_below(100) < percent;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Handles of the order table stand-in
  function automatic bit handle_available();
    return fresh_handle < NUM_HANDLES || handle_fifo.size() > 0;
  endfunction

  function automatic int unsigned next_handle();
    return (fresh_handle < NUM_HANDLES) ? fresh_handle : handle_fifo[0];
  endfunction

  function automatic void take_handle();
    if (fresh_handle < NUM_HANDLES) fresh_handle++;
    else void'(handle_fifo.pop_front());
  endfunction

  handle_gen_t late_deletes[$];
  coid_key_t late_keys[handle_gen_t];

  function automatic void end_order(int unsigned handle);
    handle_gen_t ended;
    order_live[handle] = 0;
    handle_fifo.push_back(handle);
    ended.handle = 16'(handle);
    ended.generation = order_generation[handle];
    late_keys[ended] = order_key[handle];
  endfunction

  function automatic coid_key_t coid_key(bit [1:0] session, bit [63:0] coid);
    return {session, coid};
  endfunction

  function automatic bit coid_live(coid_key_t key);
    if (!coid_model.exists(key)) return 0;
    return order_live.exists(
        coid_model[key].handle
    ) && order_live[coid_model[key].handle] && order_generation[coid_model[key].handle] ==
        coid_model[key].generation && order_key[coid_model[key].handle] == key;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Driving helpers
  task automatic idle_inputs();
    slot.slot_valid = 1'b0;
    slot.session = '0;
    slot.ord_valid = 1'b0;
    slot.ord = '0;
    slot.ord_reason = REASON_NONE;
    slot.ord_launch = '0;
    slot.ord_epoch = '0;
    slot.exe_valid = 1'b0;
    slot.exe = '0;
    slot.exe_reason = REASON_NONE;
    slot.exe_launch = '0;
    slot.rb_valid = 1'b0;
    slot.rb_table = '0;
    slot.rb_index = '0;
    slot.rb_key = '0;
    slot.ahead_session = '0;
    slot.ahead_ord_valid = 1'b0;
    slot.ahead_ord_coid = '0;
    slot.ahead_ord_account = '0;
    slot.ahead_ord_instrument = '0;
    slot.ahead_exe_valid = 1'b0;
    slot.ahead_exe_account = '0;
    slot.ahead_exe_instrument = '0;
    slot.ahead_rb_valid = 1'b0;
    slot.ahead_rb_table = '0;
    slot.ahead_rb_account = '0;
    slot.ahead_rb_key = '0;
    ledger.slot_valid = 1'b0;
    ledger.session = '0;
    ledger.ord_valid = 1'b0;
    ledger.ord_accept = 1'b0;
    ledger.ord_reason = REASON_NONE;
    ledger.exe_valid = 1'b0;
    order_ctx.risk_check = 1'b0;
    order_ctx.sell = 1'b0;
    order_ctx.reserve_delta = '0;
    order_ctx.qty_delta = '0;
    order_ctx.handle = '0;
    order_ctx.generation = '0;
    exec_delta.apply = 1'b0;
    exec_delta.sell = 1'b0;
    exec_delta.release_notional = '0;
    exec_delta.release_qty = '0;
    exec_delta.fill = 1'b0;
    exec_delta.fill_qty = '0;
    exec_delta.fill_notional = '0;
    exec_delta.anomaly = '0;
    hash_update.coid_delete_valid = 1'b0;
    hash_update.coid_delete_session = '0;
    hash_update.coid_delete_coid = '0;
    hash_update.coid_delete_handle = '0;
    hash_update.coid_delete_generation = '0;
    hash_update.ai_free_valid = 1'b0;
    hash_update.ai_free_index = '0;
    hash_update.ai_free_account = '0;
    hash_update.ai_free_instrument = '0;
  endtask

  // ---------------------------------------------------------------------------------------
  // Instrument commands
  typedef struct {
    bit [1:0]  op;
    bit [31:0] id;
    bit [15:0] index;
  } command_t;

  command_t command_queue[$];
  command_t command_after_reset[$];
  bit command_busy;
  command_t command_now;
  longint command_start;

  function automatic void expect_command(command_t command, output bit [2:0] status,
                                         output bit [15:0] index, output bit changes);
    changes = 0;
    index   = 0;
    case (command.op)
      2'd1: begin
        if (command.index >= NUM_INSTRUMENTS) begin
          status = 3'd4;
        end else if (instr_model.exists(command.id)) begin
          status = 3'd1;
          index  = instr_model[command.id];
        end else begin
          status  = 3'd0;
          changes = 1;
        end
      end
      2'd2: begin
        if (instr_model.exists(command.id)) begin
          status  = 3'd0;
          index   = instr_model[command.id];
          changes = 1;
        end else begin
          status = 3'd3;
        end
      end
      2'd3: begin
        if (instr_model.exists(command.id)) begin
          status = 3'd0;
          index  = instr_model[command.id];
        end else begin
          status = 3'd3;
        end
      end
      default: status = 3'd3;
    endcase
  endfunction

  // Take a response seen in this cycle; the change is visible to lookups from this cycle on
  task automatic command_response();
    bit [2:0] status;
    bit [15:0] index;
    bit changes;
    if (!cmd.resp_valid) return;
    if (!command_busy) begin
      error("response without a command");
      return;
    end
    expect_command(command_now, status, index, changes);
    if (cmd.resp_status != status || (status <= 3'd1 && cmd.resp_index != index)) begin
      error($sformatf(
            "command op %0d id %h: status %0d index %0d, expected %0d index %0d",
            command_now.op,
            command_now.id,
            cmd.resp_status,
            cmd.resp_index,
            status,
            index
            ));
    end
    if (changes && command_now.op == 2'd1) instr_model[command_now.id] = command_now.index;
    if (changes && command_now.op == 2'd2) instr_model.delete(command_now.id);
    command_busy = 0;
    commands_done++;
  endtask

  task automatic command_drive();
    if (command_busy && cycle - command_start > 2000) error("command never answered");
    cmd.req_valid = command_queue.size() > 0;
    if (cycle == 0 && cmd.req_valid) cover_first_cycle_requests++;
    if (command_queue.size() > 0) begin
      cmd.req_op = command_queue[0].op;
      cmd.req_id = command_queue[0].id;
      cmd.req_index = command_queue[0].index;
    end
  endtask

  // A request is taken at the edge that ends a cycle with valid and ready
  task automatic command_handshake();
    if (cmd.req_valid && cmd.req_ready) begin
      if (command_busy) error("request taken while a command is outstanding");
      command_busy  = 1;
      command_now   = command_queue.pop_front();
      command_start = cycle;
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Stage 9 prediction, from the model after every decision up to the previous cycle
  function automatic bit pair_present(pair_t pair);
    return pair_model.exists(pair);
  endfunction

  task automatic predict_verdicts(int unsigned at);
    slot_t x;
    slot_t y;
    bit y_exe;
    bit y_ord;
    bit e_alloc;
    bit o_need;
    bit need_e;
    bit exe_full;
    bit own_match;
    int unsigned free_count;
    x = ring[at%RING];
    y = ring[(at+RING-1)%RING];
    free_count = NUM_HANDLES - pair_model.size();
    y_exe = y.slot_valid && y.exe_valid && y.exe_reason == REASON_NONE;
    y_ord = y.slot_valid && y.ord_valid && y.ord_reason == REASON_NONE;
    e_alloc = y_exe && y.fill && !pair_present({y.exe_account, y.exe_instrument}) &&
        !y.exp_exe_full;
    o_need = y_ord && (y.ord_type == TYPE_NEW || y.ord_type == TYPE_REPLACE) &&
        !pair_present({y.account, y.instrument}) &&
        !(e_alloc && {y.exe_account, y.exe_instrument} == {y.account, y.instrument});

    need_e = 0;
    if (x.slot_valid && x.exe_valid && x.exe_reason == REASON_NONE && x.fill) begin
      need_e = (!pair_present({x.exe_account, x.exe_instrument}) &&
                !(e_alloc && {y.exe_account, y.exe_instrument} == {x.exe_account, x.exe_instrument})
          ) || (y_exe && {y.exe_account, y.exe_instrument} == {x.exe_account, x.exe_instrument});
    end
    exe_full = need_e && !(free_count >= 1 + e_alloc + o_need);
    ring[at%RING].exp_exe_full = exe_full;

    own_match = x.slot_valid && x.exe_valid && x.exe_reason == REASON_NONE && x.fill
        && {x.exe_account, x.exe_instrument} == {x.account, x.instrument};
    for (int combination = 0; combination < 4; combination++) begin
      bit ahead;
      bit need_o;
      bit counted;
      ahead = combination[0];
      need_o = x.slot_valid && x.ord_valid && x.ord_reason == REASON_NONE
          && (x.ord_type == TYPE_NEW || x.ord_type == TYPE_REPLACE)
          && !(own_match && !exe_full)
          && ((!pair_present({x.account, x.instrument}) &&
          !(e_alloc && {y.exe_account, y.exe_instrument} == {x.account, x.instrument}) &&
          !(ahead && o_need && {y.account, y.instrument} == {x.account, x.instrument})) ||
          (y_exe && {y.exe_account, y.exe_instrument} == {x.account, x.instrument}));
      counted = free_count > RESERVE + e_alloc + (ahead && o_need) + (need_e && !exe_full);
      ring[at%RING].exp_reason[combination] = (need_o && !counted)
          ? REASON_CAPACITY_POSITIONS : REASON_NONE;

      // In the full scenario every client order ID shares one bucket pair and the stash
      if (scenario == "full" && x.slot_valid && x.ord_valid && x.ord_reason == REASON_NONE
          && x.ord_type == TYPE_NEW && !coid_model.exists(
              coid_key(x.session, x.coid)
          )) begin
        int unsigned taken;
        taken = coid_model.size();
        if (ahead && y_ord && y.ord_type == TYPE_NEW && !coid_model.exists(
                coid_key(y.session, y.coid)
            )) begin
          taken++;
        end
        if (taken >= 12) ring[at%RING].exp_reason[combination] = REASON_CAPACITY_COID;
      end
    end
    if (ring[at%RING].exp_reason[0] == REASON_CAPACITY_COID
        || ring[at%RING].exp_reason[1] == REASON_CAPACITY_COID) begin
      cover_capacity_coid++;
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // New records for the slot of this cycle
  function automatic pair_t random_pair();
    if (pair_pool.size() > 0 && (chance(90) || scenario == "race")) begin
      return pair_pool[random_below(pair_pool.size())];
    end
    return {16'(random_below(pool_pair_accounts)), 32'(1000 + random_below(pool_pair_instruments))};
  endfunction

  function automatic bit [31:0] random_instrument();
    if (instrument_ids.size() == 0) return 32'h1234;
    return instrument_ids[random_below(instrument_ids.size())];
  endfunction

  task automatic new_slot();
    slot_t s;
    int unsigned session;
    longint at;
    at = cycle + 1;
    s = empty_slot();
    session = at % SESSIONS;
    s.slot_valid = at >= INIT_CYCLES;

    // Give each session one slot in every six, leaving two free
    if (scenario == "load" || scenario == "full_rate" || scenario == "collide") begin
      session = (at % 6) % SESSIONS;
      s.slot_valid = at >= INIT_CYCLES && at % 6 < SESSIONS;
    end
    s.session = 2'(session);
    if (scenario == "park" && park_phase != 0) begin
      park_slot(s, at);
      ring[at%RING] = s;
      return;
    end
    if (s.slot_valid && plan_queue.size() > 0 && plan_queue[0].session == session
        && at - last_order[session] >= 6 && at - last_exe[session] >= 6) begin
      plan_t plan;
      plan = plan_queue.pop_front();
      s.ord_valid = plan.ord_valid;
      s.ord_type = plan.ord_type;
      s.coid = plan.coid;
      {s.account, s.instrument} = plan.pair;
      s.accept_mode = plan.accept_mode;
      s.exe_valid = plan.exe_valid;
      {s.exe_account, s.exe_instrument} = plan.exe_pair;
      s.fill = plan.fill;
      s.late_delete = plan.delete_valid;
      s.late_handle = plan.delete_handle;
      s.late_generation = plan.delete_generation;
      s.late_key = plan.delete_key;
      s.silent_end = plan.silent_end;
      s.silent_handle = plan.silent_handle;
      if (s.ord_valid) last_order[session] = at;
      if (s.exe_valid) last_exe[session] = at;
      ring[at%RING] = s;
      return;
    end
    if (!random_traffic) begin
      ring[at%RING] = s;
      return;
    end
    if (s.slot_valid && at - last_order[session] >= 6 && chance(order_percent)) begin
      int unsigned kind;
      last_order[session] = at;
      s.ord_valid = 1;
      kind = random_below(100);
      s.ord_type = (kind < 55) ? TYPE_NEW : (kind < 80) ? TYPE_CANCEL : TYPE_REPLACE;
      if (scenario == "load") s.ord_type = TYPE_NEW;
      s.coid = 64'(random_below(pool_coid)) + 64'h100;
      if (scenario == "race") s.coid = race_coids[session][random_below(3)];

      // Gate cancels carry a zero COID
      if (s.ord_type == TYPE_CANCEL && chance(10)) begin
        s.gate_cancel = 1;
        s.coid = 0;
      end
      {s.account, s.instrument} = random_pair();
      if (chance(20) || scenario == "evict") s.instrument = random_instrument();
      if (scenario == "evict" && chance(80)) s.instrument = moving_instrument();
      if (chance(garbage_percent)) begin
        s.ord_reason = REASON_BAD_FIELD;
        s.coid = {$urandom(), $urandom()};
        s.account = 16'($urandom());
        s.instrument = $urandom();
      end
    end
    if (s.slot_valid && at - last_exe[session] >= 6 && chance(exe_percent)) begin
      last_exe[session] = at;
      s.exe_valid = 1;
      {s.exe_account, s.exe_instrument} = random_pair();
      s.fill = chance(fill_percent);
      if (chance(garbage_percent)) begin
        s.exe_reason = REASON_MALFORMED_KEEP;
        s.exe_account = 16'($urandom());
        s.exe_instrument = $urandom();
        s.fill = 0;
      end
    end
    ring[at%RING] = s;
  endtask

  task automatic drive_slot();
    slot_t s;
    slot_t next;
    next = ring[(cycle+1)%RING];
    slot.ahead_session = next.session;
    slot.ahead_ord_valid = next.slot_valid && next.ord_valid && next.ord_reason == REASON_NONE
        && !next.gate_cancel;
    slot.ahead_ord_coid = next.coid;
    slot.ahead_ord_account = next.account;
    slot.ahead_ord_instrument = next.instrument;
    slot.ahead_exe_valid = next.slot_valid && next.exe_valid && next.exe_reason == REASON_NONE;
    slot.ahead_exe_account = next.exe_account;
    slot.ahead_exe_instrument = next.exe_instrument;
    slot.ahead_rb_valid = 1'b0;
    slot.ahead_rb_table = '0;
    slot.ahead_rb_account = '0;
    slot.ahead_rb_key = '0;

    // Show records that do not come, as framers do whose last beat is late
    if (phantom_percent > 0 && !slot.ahead_ord_valid && chance(phantom_percent)) begin
      slot.ahead_ord_valid = 1'b1;
      slot.ahead_ord_coid = {$urandom(), $urandom()};
      {slot.ahead_ord_account, slot.ahead_ord_instrument} = random_pair();
    end
    if (phantom_percent > 0 && !slot.ahead_exe_valid && chance(phantom_percent)) begin
      slot.ahead_exe_valid = 1'b1;
      {slot.ahead_exe_account, slot.ahead_exe_instrument} = random_pair();
    end

    s = ring[cycle%RING];
    slot.slot_valid = s.slot_valid;
    slot.session = s.session;
    slot.ord_valid = s.ord_valid;
    slot.ord = '0;
    slot.ord.msg_type = s.ord_type;
    slot.ord.session = 8'(s.session);
    slot.ord.flags[FLAG_GATE_CANCEL] = s.gate_cancel;
    slot.ord.coid = s.coid;
    slot.ord.account = s.account;
    slot.ord.instrument = s.instrument;
    slot.ord_reason = s.ord_reason;
    slot.exe_valid = s.exe_valid;
    slot.exe = '0;
    slot.exe.msg_type = s.fill ? EXEC_FILL : EXEC_ACK;
    slot.exe.account = s.exe_account;
    slot.exe.instrument = s.exe_instrument;
    slot.exe_reason = s.exe_reason;

    // Record the expected snapshot. Gate cancels do not look up.
    if (s.ord_valid && s.ord_reason == REASON_NONE && !s.gate_cancel) begin
      coid_key_t key;
      key = coid_key(s.session, s.coid);
      ring[cycle%RING].exp_instr_hit = instr_model.exists(s.instrument);
      ring[cycle%RING].exp_instr_index = instr_model.exists(s.instrument) ?
          instr_model[s.instrument] : 16'd0;
      ring[cycle%RING].exp_coid_hit = coid_model.exists(key);
      ring[cycle%RING].exp_coid = coid_model.exists(key) ? coid_model[key] : '0;
      ring[cycle%RING].exp_ord_ai_hit = pair_present({s.account, s.instrument});
      ring[cycle%RING].exp_ord_ai_index = pair_present({s.account, s.instrument}) ?
          pair_model[{s.account, s.instrument}] : 0;
    end
    if (s.exe_valid && s.exe_reason == REASON_NONE) begin
      ring[cycle%RING].exp_exe_ai_hit = pair_present({s.exe_account, s.exe_instrument});
      ring[cycle%RING].exp_exe_ai_index = pair_present({s.exe_account, s.exe_instrument}) ?
          pair_model[{s.exe_account, s.exe_instrument}] : 0;
    end
  endtask

  // Check the registered results of the slot three cycles back
  task automatic check_stage3();
    slot_t s;
    if (cycle < 3) return;
    s = ring[(cycle-3)%RING];
    if (s.ord_valid && s.ord_reason == REASON_NONE && !s.gate_cancel) begin
      lookups_checked++;
      if (lookup.ord_instr_hit != s.exp_instr_hit
          || (s.exp_instr_hit && lookup.ord_instr_index != s.exp_instr_index)) begin
        error($sformatf(
              "instrument %h: hit %0d index %0d, expected %0d index %0d",
              s.instrument,
              lookup.ord_instr_hit,
              lookup.ord_instr_index,
              s.exp_instr_hit,
              s.exp_instr_index
              ));
      end
      if (lookup.ord_coid_hit != s.exp_coid_hit || (s.exp_coid_hit
          && {lookup.ord_coid_handle, lookup.ord_coid_generation} != s.exp_coid)) begin
        error($sformatf(
              "coid %0d/%h: hit %0d %0d.%0d, expected %0d %0d.%0d",
              s.session,
              s.coid,
              lookup.ord_coid_hit,
              lookup.ord_coid_handle,
              lookup.ord_coid_generation,
              s.exp_coid_hit,
              s.exp_coid.handle,
              s.exp_coid.generation
              ));
      end
      if (lookup.ord_ai_hit != s.exp_ord_ai_hit
          || (s.exp_ord_ai_hit && lookup.ord_ai_index != s.exp_ord_ai_index)) begin
        error($sformatf(
              "order pair %h/%h: hit %0d index %0d, expected %0d index %0d",
              s.account,
              s.instrument,
              lookup.ord_ai_hit,
              lookup.ord_ai_index,
              s.exp_ord_ai_hit,
              s.exp_ord_ai_index
              ));
      end
    end else if (lookup.ord_instr_hit || lookup.ord_coid_hit || lookup.ord_ai_hit) begin
      error("order lane hit without a lookup");
    end
    if (s.exe_valid && s.exe_reason == REASON_NONE) begin
      if (lookup.exe_ai_hit != s.exp_exe_ai_hit
          || (s.exp_exe_ai_hit && lookup.exe_ai_index != s.exp_exe_ai_index)) begin
        error($sformatf(
              "report pair %h/%h: hit %0d index %0d, expected %0d index %0d",
              s.exe_account,
              s.exe_instrument,
              lookup.exe_ai_hit,
              lookup.exe_ai_index,
              s.exp_exe_ai_hit,
              s.exp_exe_ai_index
              ));
      end
    end else if (lookup.exe_ai_hit) begin
      error("execution lane hit without a lookup");
    end
  endtask

  // Whether the specification allows CAPACITY_COID for a new order whose ledger stage is at L:
  // four COID deletes in the 256 cycles before L, or eight COIDs in the table sharing a row
  function automatic bit coid_refusal_allowed(slot_t x, longint ledger_cycle);
    int unsigned recent;
    int unsigned sharing;
    bit [95:0] key;
    if (!(x.ord_valid && x.ord_reason == REASON_NONE && x.ord_type == TYPE_NEW)) return 0;
    recent = 0;
    foreach (delete_cycles[index]) begin
      if (delete_cycles[index] < ledger_cycle && delete_cycles[index] >= ledger_cycle - 256) begin
        recent++;
      end
    end
    if (recent >= 4) return 1;
    key = {30'd0, coid_key(x.session, x.coid)};
    sharing = 0;
    foreach (coid_model[held]) begin
      if (held != coid_key(x.session, x.coid) && (spec_row(
              {30'd0, held}, 0, HANDLE_ROWS
          ) == spec_row(
              key, 0, HANDLE_ROWS
          ) || spec_row(
              {30'd0, held}, 1, HANDLE_ROWS
          ) == spec_row(
              key, 1, HANDLE_ROWS
          ))) begin
        sharing++;
      end
    end
    return sharing >= 8;
  endfunction

  // Compare stage 9 verdicts with the prediction
  task automatic check_stage9();
    int unsigned at;
    if (cycle < 9) return;
    at = (cycle - 9) % RING;
    for (int combination = 0; combination < 4; combination++) begin
      ring[at].seen_reason[combination] = reason_e'(lookup.ord_reason[combination]);
      if (lookup.ord_reason[combination] == REASON_CAPACITY_COID) begin
        if (seen_capacity_coid == 0) begin
          $display("cycle %0d: first client order ID capacity verdict with %0d live", cycle,
                   coid_model.size());
        end
        seen_capacity_coid++;
      end
      if (lookup.ord_reason[combination] == REASON_CAPACITY_COID
          && ring[at].exp_reason[combination] == REASON_NONE && scenario == "collide") begin
        // The specification lets a new order be refused while removals wait
        if (coid_refusal_allowed(ring[at], cycle + 1)) begin
          ring[at].exp_reason[combination] = REASON_CAPACITY_COID;
          allowed_capacity_coid++;
        end
      end
      if (lookup.ord_reason[combination] == REASON_CAPACITY_POSITIONS
          && ring[at].exp_reason[combination] == REASON_NONE && scenario == "park"
          && pair_refusal_allowed({ring[at].account, ring[at].instrument}, cycle + 1)) begin
        // The specification lets a new entry be refused while removals wait or its rows are full
        ring[at].exp_reason[combination] = REASON_CAPACITY_POSITIONS;
        allowed_capacity_positions++;
      end
      if (lookup.ord_reason[combination] != ring[at].exp_reason[combination]) begin
        error($sformatf(
              "verdict %0d: %0d, expected %0d (pair %h/%h)",
              combination,
              lookup.ord_reason[combination],
              ring[at].exp_reason[combination],
              ring[at].account,
              ring[at].instrument
              ));
      end
    end
    ring[at].seen_exe_full = lookup.exe_position_full;
    if (lookup.exe_position_full && !ring[at].exp_exe_full && scenario == "park"
        && pair_refusal_allowed({ring[at].exe_account, ring[at].exe_instrument}, cycle + 1)) begin
      ring[at].exp_exe_full = 1;
      allowed_exe_full++;
    end
    if (lookup.exe_position_full != ring[at].exp_exe_full) begin
      error($sformatf(
            "position full %0d, expected %0d", lookup.exe_position_full, ring[at].exp_exe_full));
    end
    if (ring[at].exp_reason[0] != ring[at].exp_reason[1]) cover_combination_split++;
    if (ring[at].exp_reason[0] != REASON_NONE || ring[at].exp_reason[1] != REASON_NONE) begin
      cover_capacity_positions++;
    end
    if (ring[at].exp_exe_full) cover_exe_full++;
  endtask

  // ---------------------------------------------------------------------------------------
  // Decide the slot at L and drive the ledger-stage inputs
  task automatic decide_ledger();
    slot_t s;
    int unsigned at;
    bit [1:0] combination;
    if (cycle < 10) return;
    at = (cycle - 10) % RING;
    s = ring[at];
    combination = {prev_accept[1], prev_accept[0]};

    ledger.slot_valid = s.slot_valid;
    ledger.session = s.session;
    ledger.ord_valid = s.ord_valid;
    ledger.exe_valid = s.exe_valid;
    s.accept = 0;
    if (s.ord_valid && s.ord_reason == REASON_NONE && s.seen_reason[combination] == REASON_NONE)
    begin
      coid_key_t key;
      key = coid_key(s.session, s.coid);
      if (s.ord_type == TYPE_NEW) begin
        s.accept = !coid_live(key) && handle_available() && chance(accept_percent);
      end else begin
        s.accept = chance(accept_percent / 2);
      end
      if (s.accept_mode == 1) s.accept = handle_available() || s.ord_type != TYPE_NEW;
      if (s.accept_mode == 2) s.accept = 0;
    end
    ledger.ord_accept = s.accept;
    ledger.ord_reason = s.accept ? REASON_NONE : REASON_BAD_FIELD;
    order_ctx.handle = 16'(next_handle());
    order_ctx.generation = order_generation.exists(next_handle()) ?
        order_generation[next_handle()] + 8'd1 : 8'd1;

    // End an older order through the execution lane
    hash_update.coid_delete_valid = 1'b0;
    if (random_traffic && s.exe_valid && s.exe_reason == REASON_NONE && chance(end_percent)) begin
      foreach (order_live[handle]) begin
        if (order_live[handle] && cycle - order_birth[handle] > 24 && chance(30)) begin
          if (send_deletes || chance(100 - silent_percent)) begin
            s.end_valid  = 1;
            s.end_handle = handle;
            if (chance(reissue_percent)) begin
              late_deletes.push_back('{handle: 16'(handle), generation: order_generation[handle]
                                     });
              cover_reissued_delete++;
            end
          end else begin
            s.silent_end = 1;
            s.silent_handle = handle;
            if (chance(delay_percent))
              late_deletes.push_back('{handle: 16'(handle), generation: order_generation[handle]
                                     });
          end
          break;
        end
      end
      if (!s.silent_end && !s.end_valid && late_deletes.size() > 0 && chance(late_percent)) begin
        handle_gen_t late;
        late = late_deletes.pop_front();
        s.late_delete = 1;
        s.late_handle = late.handle;
        s.late_generation = late.generation;
        s.late_key = late_keys[late];
      end
    end
    if (s.late_delete) begin
      hash_update.coid_delete_valid = 1'b1;
      hash_update.coid_delete_session = s.late_key[65:64];
      hash_update.coid_delete_coid = s.late_key[63:0];
      hash_update.coid_delete_handle = s.late_handle;
      hash_update.coid_delete_generation = s.late_generation;
    end
    if (s.end_valid) begin
      hash_update.coid_delete_valid = 1'b1;
      hash_update.coid_delete_session = order_key[s.end_handle][65:64];
      hash_update.coid_delete_coid = order_key[s.end_handle][63:0];
      hash_update.coid_delete_handle = 16'(s.end_handle);
      hash_update.coid_delete_generation = order_generation[s.end_handle];
    end

    // Keep the cycles of recent deletes for the capacity rule
    if (hash_update.coid_delete_valid) delete_cycles.push_back(cycle);
    while (delete_cycles.size() > 0 && delete_cycles[0] < cycle - 512) void'(delete_cycles.pop_front());

    // Free the report's pair now and then
    hash_update.ai_free_valid = 1'b0;
    if (s.exe_valid && s.exe_reason == REASON_NONE && (s.want_free || chance(free_percent))) begin
      pair_t pair;
      pair = {s.exe_account, s.exe_instrument};
      if (pair_present(pair)) begin
        s.free_request = 1;
        hash_update.ai_free_valid = 1'b1;
        hash_update.ai_free_index = 17'(pair_model[pair]);
        hash_update.ai_free_account = s.exe_account;
        hash_update.ai_free_instrument = s.exe_instrument;
      end
    end
    ring[at] = s;
    prev_accept[1] = prev_accept[0];
    prev_accept[0] = s.accept;
  endtask

  // Check the rows to write at L and apply the decisions, execution lane first
  task automatic apply_ledger();
    slot_t s;
    int unsigned at;
    pair_t exe_pair;
    pair_t ord_pair;
    bit exe_alloc;
    int unsigned exe_index;
    bit ord_hit;
    int unsigned ord_index;
    bit ord_alloc;
    if (cycle < 10) return;
    at = (cycle - 10) % RING;
    s = ring[at];
    ord_alloc = 0;
    exe_pair = {s.exe_account, s.exe_instrument};
    ord_pair = {s.account, s.instrument};

    // Execution lane
    exe_alloc = 0;
    exe_index = 0;
    if (s.exe_valid && s.exe_reason == REASON_NONE) begin
      if (pair_present(exe_pair)) begin
        if (!lookup.exe_ai_write_valid || lookup.exe_ai_write_index != pair_model[exe_pair]) begin
          error($sformatf(
                "report row %0d/%0d, expected %0d",
                lookup.exe_ai_write_valid,
                lookup.exe_ai_write_index,
                pair_model[exe_pair]
                ));
        end
      end else if (s.fill && !s.seen_exe_full) begin
        exe_alloc = 1;
        exe_index = lookup.exe_ai_write_index;
        if (!lookup.exe_ai_write_valid || exe_index >= NUM_HANDLES || index_owner.exists(
                exe_index
            )) begin
          error($sformatf(
                "report allocation %0d/%0d not free (owner %h, pair %h, free count %0d model %0d)",
                lookup.exe_ai_write_valid,
                exe_index,
                index_owner.exists(
                    exe_index
                ) ? index_owner[exe_index] : 0,
                exe_pair,
                dut.u_ai.free_count,
                NUM_HANDLES - pair_model.size()
                ));
        end
      end else if (lookup.exe_ai_write_valid) begin
        error("report row without an entry");
      end
    end
    if (exe_alloc) begin
      pair_model[exe_pair]   = exe_index;
      index_owner[exe_index] = exe_pair;
    end

    // The order lane's row ignores a free of the same slot
    ord_hit   = pair_present(ord_pair);
    ord_index = ord_hit ? pair_model[ord_pair] : 0;

    if (s.end_valid) begin
      coid_key_t key;
      key = order_key[s.end_handle];
      if (coid_model.exists(
              key
          ) && coid_model[key].handle == s.end_handle &&
              coid_model[key].generation == order_generation[s.end_handle]) begin
        coid_model.delete(key);
      end
      end_order(s.end_handle);
    end
    if (s.late_delete) begin
      if (coid_model.exists(
              s.late_key
          ) && coid_model[s.late_key].handle == s.late_handle &&
              coid_model[s.late_key].generation == s.late_generation) begin
        if (order_generation[s.late_handle] != s.late_generation) cover_reused_delete++;
        coid_model.delete(s.late_key);
      end else begin
        cover_stale_delete++;
      end
    end
    if (s.silent_end && order_live.exists(s.silent_handle) && order_live[s.silent_handle]) begin
      end_order(s.silent_handle);
    end
    if (s.free_request) begin
      bit dropped;
      dropped = s.accept && (s.ord_type == TYPE_NEW || s.ord_type == TYPE_REPLACE)
          && ord_pair == exe_pair && s.ord_reason == REASON_NONE;
      if (!dropped) begin
        index_owner.delete(pair_model[exe_pair]);
        pair_model.delete(exe_pair);
        pair_freed_at[exe_pair] = cycle;
      end
    end

    // Order lane
    if (s.ord_valid && s.ord_reason == REASON_NONE && !s.gate_cancel) begin
      bit allocates;
      allocates = s.ord_type == TYPE_NEW || s.ord_type == TYPE_REPLACE;
      if (ord_hit) begin
        if (!lookup.ord_ai_write_valid || lookup.ord_ai_write_index != ord_index) begin
          error($sformatf(
                "order row %0d/%0d, expected %0d",
                lookup.ord_ai_write_valid,
                lookup.ord_ai_write_index,
                ord_index
                ));
        end
      end else if (allocates) begin
        if (s.accept && !lookup.ord_ai_write_valid) error("order row missing for an allocation");
        if (s.accept) begin
          int unsigned index;
          index = lookup.ord_ai_write_index;
          if (index >= NUM_HANDLES || index_owner.exists(
                  index
              ) || (exe_alloc && index == exe_index)) begin
            error($sformatf("order allocation %0d not free", index));
          end
          pair_model[ord_pair] = index;
          index_owner[index]   = ord_pair;
          ord_alloc = 1;
        end
      end else if (lookup.ord_ai_write_valid) begin
        error("order row without an entry");
      end

      if (s.accept && s.ord_type == TYPE_NEW) begin
        int unsigned handle;
        coid_key_t   key;
        handle = next_handle();
        key = coid_key(s.session, s.coid);
        if (coid_model.exists(key)) cover_inplace++;
        take_handle();
        order_generation[handle] = order_ctx.generation;
        order_live[handle] = 1;
        order_key[handle] = key;
        order_birth[handle] = cycle;
        coid_model[key] = '{handle: 16'(handle), generation: order_ctx.generation};
      end
    end

    // Track frees since the last quiet run for the waiting-removals rule
    if (s.free_request || exe_alloc || ord_alloc) begin
      pair_quiet_run = 0;
      if (s.free_request) pair_frees_since_quiet++;
    end else begin
      pair_quiet_run++;
      if (pair_quiet_run >= 16) pair_frees_since_quiet = 0;
    end
    if (scenario == "park") park_ledger(s, exe_alloc, ord_alloc);
  endtask

  // ---------------------------------------------------------------------------------------
  // Coverage of chains meeting lookups, taken from the design's table state
  task automatic cover_chains();
    slot_t s;
    int unsigned used[3];

    // Count chain moves, keyed delete retries and stash use of every table
    cover_retry_removals += dut.u_coid.retry_remove;
    cover_held_moves += dut.u_coid.u_location.move_update && dut.u_coid.insert_target[0].valid;
    moves[0] += dut.u_instr.u_core.move_valid;
    moves[1] += dut.u_coid.u_core.move_valid;
    moves[2] += dut.u_ai.u_core.move_valid;
    used = '{0, 0, 0};
    for (int sidx = 0; sidx < 4; sidx++) begin
      used[0] += dut.u_instr.u_core.stash_used[sidx];
      used[1] += dut.u_coid.u_core.stash_used[sidx];
      used[2] += dut.u_ai.u_core.stash_used[sidx];
    end
    for (int table_index = 0; table_index < 3; table_index++) begin
      if (used[table_index] > stash_peak[table_index]) stash_peak[table_index] = used[table_index];
    end

    // Track the parked removals of the order ID table
    if ($countones(dut.u_coid.u_core.cam_valid) > parked_peak) begin
      parked_peak = $countones(dut.u_coid.u_core.cam_valid);
    end
    deletes_sent += hash_update.coid_delete_valid;
    cover_parks += dut.u_coid.u_core.u_writes.cam_add;
    if ($countones(dut.u_ai.parked) > pair_parked_peak) begin
      pair_parked_peak = $countones(dut.u_ai.parked);
    end
    if (dut.u_ai.write_load > pair_load_peak) pair_load_peak = dut.u_ai.write_load;
    pair_parks += dut.u_ai.u_core.u_writes.cam_add;
    for (int lane = 0; lane < 2; lane++) begin
      if (dut.u_ai.insert_target[lane].valid && !dut.u_ai.insert_target[lane].stash) begin
        pin_slot[pair_t'(dut.u_ai.insert_key[lane])] = {
          dut.u_ai.insert_target[lane].way, dut.u_ai.insert_target[lane].pos
        };
      end
    end
    pair_budget_denials += !dut.u_ai.place_room && (dut.u_ai.exe_need || (|dut.u_ai.order_need));
    cover_budget_denials += dut.u_coid.plan_need && !dut.u_coid.place_room;
    if (dut.u_coid.write_load > load_peak) load_peak = dut.u_coid.write_load;

    // Lookups that meet their key in each phase of a chain step
    s = ring[cycle%RING];
    if (!(s.ord_valid && s.ord_reason == REASON_NONE)) return;
    for (int sidx = 0; sidx < 4; sidx++) begin
      if (dut.u_instr.u_core.stash_used[sidx] && dut.u_instr.u_core.stash_key[sidx] == s.instrument)
      begin
        cover_stash_lookups++;
        if (dut.u_instr.u_core.move_valid && dut.u_instr.u_core.move_sidx == sidx) begin
          cover_move_lookups++;
        end
        if (dut.u_instr.u_core.chain_decide && dut.u_instr.u_core.chain_sidx == sidx) begin
          cover_decide_lookups++;
        end
      end
      if (dut.u_coid.u_core.stash_used[sidx] && dut.u_coid.u_core.stash_key[sidx] == coid_key(
              s.session, s.coid
          )) begin
        cover_stash_lookups++;
      end
    end
    if (dut.u_instr.u_core.move_valid && dut.u_instr.u_core.move_swap
        && dut.u_instr.u_core.victim_key == s.instrument) begin
      cover_victim_lookups++;
    end
  endtask

  // Pick the instrument that a chain is moving, to look it up while it moves
  function automatic bit [31:0] moving_instrument();
    if (dut.u_instr.u_core.move_valid) begin
      if (dut.u_instr.u_core.move_swap && chance(50)) return dut.u_instr.u_core.victim_key;
      return dut.u_instr.u_core.stash_key[dut.u_instr.u_core.move_sidx];
    end
    if (dut.u_instr.u_core.chain_decide) begin
      return dut.u_instr.u_core.stash_key[dut.u_instr.u_core.chain_sidx];
    end
    for (int sidx = 0; sidx < 4; sidx++) begin
      if (dut.u_instr.u_core.stash_used[sidx]) return dut.u_instr.u_core.stash_key[sidx];
    end
    return random_instrument();
  endfunction

  // A chain move into a position that a new order's lookup saw free
  task automatic cover_free_race();
    for (int stage = 1; stage <= 8; stage++) begin
      slot_t s;
      s = ring[(cycle-stage+RING)%RING];
      if (cycle >= stage && s.ord_valid && s.ord_reason == REASON_NONE
          && s.ord_type == TYPE_NEW && dut.u_coid.u_core.move_valid
          && !dut.u_coid.u_core.move_swap) begin
        int unsigned row;
        row =
            spec_row({30'd0, coid_key(s.session, s.coid)}, dut.u_coid.u_core.move_way, HANDLE_ROWS);
        if (row == dut.u_coid.u_core.move_row) cover_race++;
      end
    end
  endtask

  // First half of a cycle, just after the rising edge
  task automatic cycle_start();
    if (random_traffic) random_commands();
    command_response();
    if (cycle < INIT_CYCLES && !init_busy) error("initialization ended early");
    if (cycle >= INIT_CYCLES && init_busy) error("initialization still busy");
    check_stage3();
    if (cycle >= 9) predict_verdicts(cycle - 9);
    decide_ledger();
    new_slot();
    drive_slot();
    cover_chains();
    cover_free_race();
    exec_delta.fill = 1'b0;
    if (cycle >= 8) begin
      slot_t s;
      s = ring[(cycle-8)%RING];
      exec_delta.fill = s.exe_valid && s.exe_reason == REASON_NONE && s.fill;
    end
    command_drive();
  endtask

  // Second half of a cycle, at the falling edge
  task automatic cycle_end();
    check_stage9();
    apply_ledger();
    command_handshake();
  endtask

  // Clear the model when reset ends
  task automatic clear_model();
    coid_model.delete();
    pair_model.delete();
    pair_freed_at.delete();
    index_owner.delete();
    instr_model.delete();
    order_live.delete();
    order_key.delete();
    order_birth.delete();
    handle_fifo.delete();
    late_deletes.delete();
    late_keys.delete();
    delete_cycles.delete();
    plan_queue.delete();
    fresh_handle  = 0;
    command_busy  = 0;
    command_queue = command_after_reset;
    command_after_reset.delete();
    prev_accept = '{0, 0};
    for (int index = 0; index < RING; index++) ring[index] = empty_slot();
    for (int session = 0; session < SESSIONS; session++) begin
      last_order[session] = -100;
      last_exe[session]   = -100;
    end
    cycle = 0;
  endtask

  // Drive and check every cycle
  int unsigned reset_pending;
  bit reset_ending;
  bit active;

  always begin
    @(posedge clk);
    #1;
    if (reset_pending > 0) begin
      rst = 1'b1;
      active = 1'b0;
      idle_inputs();
      cmd.req_valid = 1'b0;
      reset_pending--;
      reset_ending = reset_pending == 0;
    end else if (reset_ending) begin
      // The last edge saw reset, so this is cycle 0
      rst = 1'b0;
      reset_ending = 1'b0;
      clear_model();
      reset_done = 1'b1;
      active = 1'b1;
    end
    if (active) cycle_start();
    @(negedge clk);
    if (active) begin
      cycle_end();
      cycle++;
    end
  end

  // Wait for the next cycle, after the driver has run
  task automatic step();
    @(posedge clk);
    #2;
  endtask

  // Wait for the pipeline to empty
  task automatic drain(int unsigned cycles);
    int unsigned saved_order;
    int unsigned saved_exe;
    saved_order = order_percent;
    saved_exe = exe_percent;
    order_percent = 0;
    exe_percent = 0;
    repeat (cycles) step();
    order_percent = saved_order;
    exe_percent   = saved_exe;
  endtask

  // Reset for some cycles and wait for the first cycle after it
  bit reset_done;
  task automatic reset_all(int unsigned cycles);
    reset_done = 1'b0;
    reset_pending = cycles;
    while (!reset_done) step();
  endtask

  // ---------------------------------------------------------------------------------------
  // Scenarios
  // Queue instrument inserts, to be requested in the first cycle after the next reset
  task automatic queue_instrument_setup(int unsigned count);
    instrument_ids.delete();
    for (int unsigned index = 0; index < count; index++) begin
      bit [31:0] id;
      id = 32'h1000 + index * 7;
      instrument_ids.push_back(id);
      command_after_reset.push_back('{op: 2'd1, id: id, index: 16'(index % NUM_INSTRUMENTS)});
    end
  endtask

  task automatic random_commands();
    if (command_queue.size() == 0 && !command_busy && chance(5)) begin
      command_t command;
      command.op = 2'(1 + random_below(3));
      if (chance(3)) command.op = 2'd0;
      command.id = (chance(80) && instrument_ids.size() > 0) ? random_instrument() :
          32'h5000 + random_below(extra_instruments);
      command.index = 16'(random_below(NUM_INSTRUMENTS + 2));
      command_queue.push_back(command);
    end
  endtask

  task automatic run_random(longint cycles);
    bit saved;
    saved = random_traffic;
    random_traffic = 1;
    for (longint index = 0; index < cycles; index++) step();
    random_traffic = saved;
  endtask

  // Keys whose buckets overlap: eight share one bucket pair, four share only its way-0 bucket
  function automatic bit [95:0] colliding_key(bit [95:0] base, int unsigned index,
                                              int unsigned rows, inout bit [95:0] next);
    int unsigned want1;
    want1 = (index < 8) ? 0 : 1;
    while (!(spec_row(next, 0, rows) == 0 && spec_row(next, 1, rows) == want1)) next++;
    colliding_key = next;
    next++;
  endfunction

  task automatic run_evict();
    bit [31:0] ids  [$];
    bit [95:0] next;
    next = 96'h9000;
    for (int unsigned index = 0; index < 12; index++) begin
      bit [95:0] key;
      key = colliding_key(96'h9000, index, INSTR_ROWS, next);
      ids.push_back(key[31:0]);
    end
    instrument_ids = ids;
    extra_instruments = 0;
    $display("evict: %0d instruments, eight share one bucket pair", ids.size());
    for (int round = 0; round < 12; round++) begin
      // Place the keys that need the other way first, so the rest go through the stash
      for (int unsigned step_index = 0; step_index < 12; step_index++) begin
        int unsigned index;
        index = (step_index + 8) % 12;
        command_queue.push_back('{op: 2'd1, id: ids[index], index: 16'(index % NUM_INSTRUMENTS)
                                });
      end
      while (command_queue.size() > 0 || command_busy) step();
      run_random(400);
      foreach (ids[index]) begin
        if (index % 2 == round % 2)
          command_queue.push_back('{op: 2'd2, id: ids[index], index: 16'd0});
      end
      while (command_queue.size() > 0 || command_busy) step();
      run_random(200);
      $display("evict: round %0d done at cycle %0d, %0d lookups of stashed keys, %0d during a move",
               round, cycle, cover_stash_lookups, cover_move_lookups);
    end
  endtask

  // Positions pairs for the race, nine sharing one bucket pair and two only its way-0 bucket
  task automatic build_race_pairs();
    bit [95:0] next;
    pair_pool.delete();
    next = {48'd0, 16'd3, 32'd5000};
    for (int unsigned index = 0; index < 11; index++) begin
      bit [95:0] key;
      key = colliding_key(0, (index < 9) ? 0 : 8, HANDLE_ROWS, next);
      pair_pool.push_back(key[47:0]);
    end
  endtask

  // Client order IDs for the race: all in the first rows of both ways
  bit [63:0] race_coids[SESSIONS][3];
  task automatic build_race_coids();
    bit [95:0] next;
    int unsigned count;
    count = 0;
    for (int unsigned session = 0; session < SESSIONS; session++) begin
      next = {30'd0, 2'(session), 64'h100};
      for (int unsigned index = 0; index < 3; index++) begin
        bit [95:0] key;
        key = colliding_key(0, count, HANDLE_ROWS, next);
        race_coids[session][index] = key[63:0];
        count++;
      end
    end
  endtask

  function automatic plan_t empty_plan(bit [1:0] session);
    plan_t plan;
    plan.session = session;
    plan.ord_valid = 0;
    plan.ord_type = TYPE_NEW;
    plan.coid = 0;
    plan.pair = 0;
    plan.accept_mode = 0;
    plan.exe_valid = 0;
    plan.exe_pair = 0;
    plan.fill = 0;
    plan.delete_valid = 0;
    plan.delete_handle = 0;
    plan.delete_generation = 0;
    plan.delete_key = 0;
    plan.silent_end = 0;
    plan.silent_handle = 0;
    return plan;
  endfunction

  task automatic plan_order(bit [1:0] session, bit [7:0] kind, bit [63:0] coid, pair_t pair,
                            int accept_mode);
    plan_t plan;
    plan = empty_plan(session);
    plan.ord_valid = 1;
    plan.ord_type = kind;
    plan.coid = coid;
    plan.pair = pair;
    plan.accept_mode = accept_mode;
    plan_queue.push_back(plan);
  endtask

  task automatic plan_fill(bit [1:0] session, pair_t pair);
    plan_t plan;
    plan = empty_plan(session);
    plan.exe_valid = 1;
    plan.exe_pair = pair;
    plan.fill = 1;
    plan_queue.push_back(plan);
  endtask

  task automatic plan_delete(bit [1:0] session, int unsigned handle, bit [7:0] generation,
                             coid_key_t key);
    plan_t plan;
    plan = empty_plan(session);
    plan.exe_valid = 1;
    plan.exe_pair = 48'h7777_0000_0001;
    plan.delete_valid = 1;
    plan.delete_handle = 16'(handle);
    plan.delete_generation = generation;
    plan.delete_key = key;
    plan_queue.push_back(plan);
  endtask

  task automatic plan_silent_end(bit [1:0] session, int unsigned handle);
    plan_t plan;
    plan = empty_plan(session);
    plan.exe_valid = 1;
    plan.exe_pair = 48'h7777_0000_0002;
    plan.silent_end = 1;
    plan.silent_handle = handle;
    plan_queue.push_back(plan);
  endtask

  task automatic plan_end(bit [1:0] session, int unsigned handle);
    plan_t plan;
    plan = empty_plan(session);
    plan.exe_valid = 1;
    plan.exe_pair = 48'h7777_0000_0003;
    plan.silent_end = 1;
    plan.silent_handle = handle;
    plan.delete_valid = 1;
    plan.delete_handle = 16'(handle);
    plan.delete_generation = order_generation[handle];
    plan.delete_key = order_key[handle];
    plan_queue.push_back(plan);
  endtask

  task automatic run_plans();
    while (plan_queue.size() > 0 || command_queue.size() > 0 || command_busy) step();
    drain(24);
  endtask

  // Fill every table to its capacity on distinct keys
  int unsigned capacity_accounts;
  int unsigned capacity_base;
  int unsigned capacity_stride;

  function automatic pair_t capacity_pair(int unsigned index);
    return {
      16'(index % capacity_accounts),
      32'(capacity_base + (index / capacity_accounts) * capacity_stride)
    };
  endfunction

  task automatic run_capacity();
    longint started;
    int unsigned filled;
    random_traffic = 0;
    if (!$value$plusargs("accounts=%d", capacity_accounts)) capacity_accounts = 4096;
    if (!$value$plusargs("base=%h", capacity_base)) capacity_base = 32'h0200_0000;
    if (!$value$plusargs("stride=%d", capacity_stride)) capacity_stride = 1;
    $display("capacity: pairs of %0d accounts, instruments from %h in steps of %0d",
             capacity_accounts, capacity_base, capacity_stride);
    for (int unsigned index = 0; index < NUM_INSTRUMENTS; index++) begin
      command_queue.push_back('{op: 2'd1, id: 32'h0100_0000 + index * 13, index: 16'(index)});
    end
    started = cycle;
    for (int unsigned index = 0; index < NUM_HANDLES; index++) begin
      pair_t pair;
      pair = (index < NUM_HANDLES - RESERVE) ? capacity_pair(index) : capacity_pair(0);
      plan_order(2'(index % SESSIONS), TYPE_NEW, 64'(index) + 64'h1_0000_0000, pair, 1);
      if (plan_queue.size() >= 64) begin
        while (plan_queue.size() > 16) step();
      end
      if (index % 8192 == 8191) begin
        $display("capacity: %0d orders sent by cycle %0d, %0d instruments inserted", index + 1,
                 cycle, commands_done);
      end
    end
    for (int unsigned index = NUM_HANDLES - RESERVE; index < NUM_HANDLES; index++) begin
      plan_fill(2'(index % SESSIONS), capacity_pair(index));
    end
    run_plans();
    $display("capacity: %0d client order IDs, %0d positions entries, %0d instruments at cycle %0d",
             coid_model.size(), pair_model.size(), instr_model.size(), cycle);
    if (coid_model.size() != NUM_HANDLES) error("client order IDs short of capacity");
    if (pair_model.size() != NUM_HANDLES) error("positions entries short of capacity");
    if (instr_model.size() != NUM_INSTRUMENTS) error("instruments short of capacity");

    // One more of each is refused
    filled = cover_capacity_positions;
    plan_order(2'd0, TYPE_NEW, 64'h2_0000_0000, capacity_pair(NUM_HANDLES + 7), 0);
    plan_fill(2'd1, capacity_pair(NUM_HANDLES + 9));
    run_plans();
    if (cover_capacity_positions == filled) error("no positions capacity reject past the end");
    if (cover_exe_full == 0) error("no position-full report past the end");

    // Look every key up again
    for (int unsigned index = 0; index < NUM_HANDLES; index += (NUM_HANDLES / 4096) + 1) begin
      plan_order(2'(index % SESSIONS), TYPE_CANCEL, 64'(index) + 64'h1_0000_0000, capacity_pair(
                 index), 2);
    end
    run_plans();
    $display("capacity: done at cycle %0d (%0d cycles)", cycle, cycle - started);
  endtask

  // Fill the order ID table to every handle with four sessions at full rate
  task automatic run_full_rate();
    longint started;
    longint limit;
    random_traffic = 0;
    $display("full rate: %0d new orders, four sessions, one record every 6 cycles each",
             NUM_HANDLES);
    while (init_busy) step();
    started = cycle;
    for (int unsigned index = 0; index < NUM_HANDLES; index++) begin
      bit [63:0] coid;
      coid = 64'h10_0000 + 64'(index / SESSIONS);
      plan_order(2'(index % SESSIONS), TYPE_NEW, coid, 48'h0005_0000_0300, 1);
      if (plan_queue.size() >= 64) begin
        while (plan_queue.size() > 16) step();
      end
      if (index % 8192 == 8191) begin
        $display("full rate: %0d orders sent by cycle %0d, %0d live, stash peak %0d, %0d moves",
                 index + 1, cycle, coid_model.size(), stash_peak[1], moves[1]);
      end
    end
    run_plans();
    $display("full rate: %0d client order IDs at cycle %0d (%0d cycles), stash peak %0d, %0d moves",
             coid_model.size(), cycle, cycle - started, stash_peak[1], moves[1]);
    if (coid_model.size() != NUM_HANDLES) error("client order IDs short of capacity");
    if (seen_capacity_coid != 0) begin
      error($sformatf("%0d client order ID capacity verdicts before capacity", seen_capacity_coid));
    end

    // Four orders every six cycles, with the plan queue's start-up and the drain
    limit = longint'(NUM_HANDLES) * 6 / SESSIONS + 200;
    if (cycle - started > limit)
      error($sformatf("orders not sent at full rate (limit %0d)", limit));

    // Look every key up again
    for (int unsigned index = 0; index < NUM_HANDLES; index += (NUM_HANDLES / 4096) + 1) begin
      plan_order(2'(index % SESSIONS), TYPE_CANCEL, 64'h10_0000 + 64'(index / SESSIONS),
                 48'h0005_0000_0300, 2);
    end
    run_plans();
    $display("full rate: done at cycle %0d", cycle);
  endtask

  // Fill one bucket pair and the stash with client order IDs, then split the verdict
  task automatic run_full();
    bit [63:0] keys[SESSIONS][4];
    int unsigned split_seen;
    random_traffic = 0;
    for (int unsigned session = 0; session < SESSIONS; session++) begin
      bit [95:0] next;
      next = {30'd0, 2'(session), 64'h400};
      for (int unsigned index = 0; index < 4; index++) begin
        while (!(spec_row(
            next, 0, HANDLE_ROWS
        ) == 0 && spec_row(
            next, 1, HANDLE_ROWS
        ) == 0))
        next++;
        keys[session][index] = next[63:0];
        next++;
      end
    end

    $display("full: twelve client order IDs in one bucket pair and the stash");
    for (int unsigned index = 0; index < 12; index++) begin
      plan_order(2'(index % SESSIONS), TYPE_NEW, keys[index%SESSIONS][index/SESSIONS],
                 48'h0003_0000_0200, 1);
      run_plans();
    end
    if (coid_model.size() != 12) error("full: the twelve inserts did not all land");

    $display("full: a thirteenth is refused");
    plan_order(2'd0, TYPE_NEW, keys[0][3], 48'h0003_0000_0200, 0);
    run_plans();

    $display("full: free one place, two orders in adjacent slots, the first accepted");
    plan_delete(2'd1, coid_model[coid_key(2'd1, keys[1][0])].handle, coid_model[coid_key(
                2'd1, keys[1][0])].generation, coid_key(2'd1, keys[1][0]));
    run_plans();
    split_seen = cover_combination_split;
    plan_order(2'd2, TYPE_NEW, keys[2][3], 48'h0003_0000_0200, 1);
    plan_order(2'd3, TYPE_NEW, keys[3][3], 48'h0003_0000_0200, 1);
    run_plans();
    if (!coid_model.exists(
            coid_key(2'd2, keys[2][3])
        ) || coid_model.exists(
            coid_key(2'd3, keys[3][3])
        )) begin
      error("full: the first order should take the last place");
    end

    $display("full: free one place, two orders in adjacent slots, the first rejected");
    plan_delete(2'd1, coid_model[coid_key(2'd1, keys[1][1])].handle, coid_model[coid_key(
                2'd1, keys[1][1])].generation, coid_key(2'd1, keys[1][1]));
    run_plans();
    plan_order(2'd0, TYPE_NEW, keys[0][3], 48'h0003_0000_0200, 2);
    plan_order(2'd1, TYPE_NEW, keys[1][0], 48'h0003_0000_0200, 1);
    run_plans();
    if (!coid_model.exists(coid_key(2'd1, keys[1][0]))) error("full: the second order should fit");
    if (cover_capacity_coid < 3) error("full: client order ID capacity verdicts not all seen");
  endtask

  // Stale entry overwritten in place and deletes whose handle no longer matches
  task automatic run_stale();
    coid_key_t   key;
    handle_gen_t first;
    handle_gen_t second;
    random_traffic = 0;
    key = coid_key(2'd1, 64'h77);

    $display("stale: insert, end the order without a delete");
    plan_order(2'd1, TYPE_NEW, 64'h77, 48'h0001_0000_0100, 1);
    run_plans();
    first = coid_model[key];
    plan_silent_end(2'd2, first.handle);
    run_plans();

    $display("stale: a new order with the same ID overwrites the stale entry");
    plan_order(2'd1, TYPE_NEW, 64'h77, 48'h0001_0000_0100, 1);
    run_plans();
    second = coid_model[key];
    if (second == first) error("second order took the stale handle");

    $display("stale: the late delete of the first order changes nothing");
    plan_delete(2'd3, first.handle, first.generation, key);
    plan_order(2'd1, TYPE_CANCEL, 64'h77, 48'h0001_0000_0100, 2);
    run_plans();

    $display("stale: reuse the first handle under a new generation, then delete it late");
    for (int unsigned index = 0; index < NUM_HANDLES + 2; index++) begin
      plan_order(2'(index % SESSIONS), TYPE_NEW, 64'h1000 + 64'(index), 48'h0002_0000_0100, 1);
      run_plans();
      foreach (order_live[handle]) begin
        if (order_live[handle] && handle != second.handle) begin
          plan_silent_end(2'd0, handle);
          break;
        end
      end
      run_plans();
    end
    plan_delete(2'd3, first.handle, first.generation, key);
    plan_order(2'd1, TYPE_CANCEL, 64'h77, 48'h0001_0000_0100, 2);
    run_plans();

    $display("stale: the delete of the live order removes the only copy");
    plan_delete(2'd3, second.handle, second.generation, key);
    run_plans();
    plan_order(2'd1, TYPE_CANCEL, 64'h77, 48'h0001_0000_0100, 2);
    run_plans();
    if (coid_model.exists(key)) error("client order ID still present after its delete");
    if (cover_inplace == 0) error("no overwrite of a stale entry");
    if (cover_stale_delete < 2) error("late deletes were not exercised");
  endtask

  // Find a client order ID whose key shares both buckets of another
  function automatic bit same_rows(bit [95:0] first, bit [95:0] second);
    return spec_row(first, 0, HANDLE_ROWS) == spec_row(second, 0, HANDLE_ROWS) &&
        spec_row(first, 1, HANDLE_ROWS) == spec_row(second, 1, HANDLE_ROWS);
  endfunction

  function automatic bit [63:0] same_buckets(coid_key_t key, bit [1:0] session, bit [63:0] from);
    bit [63:0] coid;
    coid = from;
    while (!same_rows({30'd0, coid_key(session, coid)}, {30'd0, key})) coid++;
    return coid;
  endfunction

  // A late delete after its handle was inserted again
  task automatic delete_late();
    coid_key_t   key;
    coid_key_t   other;
    handle_gen_t first;
    handle_gen_t second;

    $display("delete: a late delete after its handle was inserted again removes its key");
    plan_order(2'd0, TYPE_NEW, 64'h51, 48'h0001_0000_0100, 1);
    run_plans();
    key   = coid_key(2'd0, 64'h51);
    first = coid_model[key];
    plan_silent_end(2'd1, first.handle);
    run_plans();
    while (next_handle() != first.handle) begin
      int unsigned handle;
      handle = next_handle();
      plan_order(2'd2, TYPE_NEW, 64'h600 + 64'(handle), 48'h0002_0000_0100, 1);
      run_plans();
      plan_end(2'd3, handle);
      run_plans();
    end
    plan_order(2'd2, TYPE_NEW, 64'h52, 48'h0001_0000_0100, 1);
    run_plans();
    other  = coid_key(2'd2, 64'h52);
    second = coid_model[other];
    if (second.handle != first.handle) error("second order did not take the first handle");
    plan_delete(2'd3, first.handle, first.generation, key);
    run_plans();
    drain(40);
    plan_order(2'd0, TYPE_CANCEL, 64'h51, 48'h0001_0000_0100, 2);
    plan_order(2'd2, TYPE_CANCEL, 64'h52, 48'h0001_0000_0100, 2);
    run_plans();
    if (cover_reused_delete == 0) error("the late delete did not match its key");
    plan_end(2'd3, second.handle);
    run_plans();
    if (cover_retry_removals == 0) error("no entry was removed by a keyed retry");
  endtask

  // A delete sent twice, after another key took its slot
  task automatic delete_repeated();
    coid_key_t key;
    handle_gen_t first;
    bit [63:0] coid;

    $display("delete: a repeated delete leaves the next key in the slot alone");
    plan_order(2'd0, TYPE_NEW, 64'h53, 48'h0001_0000_0100, 1);
    run_plans();
    key   = coid_key(2'd0, 64'h53);
    first = coid_model[key];
    plan_end(2'd1, first.handle);
    run_plans();
    coid = same_buckets(key, 2'd2, 64'h1000);
    plan_order(2'd2, TYPE_NEW, coid, 48'h0001_0000_0100, 1);
    run_plans();
    plan_delete(2'd3, first.handle, first.generation, key);
    run_plans();
    drain(40);
    plan_order(2'd2, TYPE_CANCEL, coid, 48'h0001_0000_0100, 2);
    plan_order(2'd0, TYPE_CANCEL, 64'h53, 48'h0001_0000_0100, 2);
    run_plans();
    if (!coid_model.exists(coid_key(2'd2, coid))) error("the repeated delete changed the model");
  endtask

  // Deletes right behind the insert of their order
  task automatic delete_behind();
    coid_key_t key;
    bit [63:0] coid;

    $display("delete: deletes one, two and three cycles behind the insert of their order");
    for (int unsigned gap = 1; gap <= 3; gap++) begin
      int unsigned handle;
      bit [7:0] generation;
      handle = next_handle();
      generation = order_generation.exists(handle) ? order_generation[handle] + 8'd1 : 8'd1;
      coid = 64'h70 + 64'(gap);
      key = coid_key(2'd0, coid);
      plan_order(2'd0, TYPE_NEW, coid, 48'h0001_0000_0100, 1);
      plan_delete(2'(gap), handle, generation, key);
      run_plans();
      if (coid_model.exists(key)) error($sformatf("delete %0d cycles behind was not applied", gap));
      drain(40);
      plan_order(2'd0, TYPE_CANCEL, coid, 48'h0001_0000_0100, 2);
      run_plans();
      plan_silent_end(2'd1, handle);
      run_plans();
    end
  endtask

  // Client order IDs that all land on way 0, position 0. Eight keys fill one bucket pair, so
  // every later key that shares its way-1 bucket goes to way 0. Thirty-two way-0 buckets then get
  // four keys each, the first at position 0 because the start position is a multiple of four,
  // and the first is deleted again. From then on every insert and every delete meets one RAM.
  localparam int unsigned COLLIDE_BUCKETS = 32;
  localparam int unsigned COLLIDE_KEYS = 8;
  localparam int unsigned COLLIDE_AGE = 12;
  localparam int unsigned COLLIDE_FIRST_ROW = 11;
  localparam int unsigned COLLIDE_ROW_STEP = 7;

  bit [63:0] collide_coids[COLLIDE_BUCKETS+1][COLLIDE_KEYS];
  int unsigned collide_rows[COLLIDE_BUCKETS+1];
  int unsigned collide_way1_row;

  // Scan client order IDs once per session and keep the keys of each wanted bucket pair
  task automatic find_collide_keys();
    collide_way1_row = 5 % HANDLE_ROWS;
    for (int unsigned bucket = 0; bucket <= COLLIDE_BUCKETS; bucket++) begin
      collide_rows[bucket] = (COLLIDE_FIRST_ROW + COLLIDE_ROW_STEP * bucket) % HANDLE_ROWS;
    end
    for (int unsigned session = 0; session < SESSIONS; session++) begin
      int unsigned found[COLLIDE_BUCKETS+1];
      int unsigned missing;
      bit [63:0] coid;
      found = '{default: 0};
      missing = 0;
      for (int unsigned bucket = 0; bucket <= COLLIDE_BUCKETS; bucket++) begin
        if (bucket % SESSIONS == session || (bucket == COLLIDE_BUCKETS && session == 0)) missing++;
      end
      coid = 64'h00C0_0000_0000;
      while (missing > 0) begin
        bit [95:0] key;
        int unsigned row0;
        int unsigned bucket;
        key  = {30'd0, coid_key(2'(session), coid)};
        row0 = spec_row(key, 0, HANDLE_ROWS);
        bucket = (row0 - COLLIDE_FIRST_ROW) / COLLIDE_ROW_STEP;
        if (row0 >= COLLIDE_FIRST_ROW && (row0 - COLLIDE_FIRST_ROW) % COLLIDE_ROW_STEP == 0
            && bucket <= COLLIDE_BUCKETS
            && (bucket % SESSIONS == session || (bucket == COLLIDE_BUCKETS && session == 0))
            && found[bucket] < COLLIDE_KEYS && spec_row(key, 1, HANDLE_ROWS) == collide_way1_row)
        begin
          collide_coids[bucket][found[bucket]] = coid;
          found[bucket]++;
          if (found[bucket] == COLLIDE_KEYS) missing--;
        end
        coid++;
      end
    end
  endtask

  // Every slot inserts into one bucket's position 0 and deletes the key inserted twelve slots
  // before, in bursts at the full rate of four sessions. A deleted key's bucket takes its next
  // key twenty slots later, so the parked removals outlive a burst's growth and fill the budget.
  // New keys then go to the stash, and once it is full they are refused.
  task automatic run_collide();
    coid_key_t occupant[COLLIDE_BUCKETS];
    bit occupied[COLLIDE_BUCKETS];
    int unsigned slots;
    int unsigned burst;
    int unsigned pause;
    int unsigned collide_slots;
    int unsigned parks_before;
    random_traffic = 0;
    if (!$value$plusargs("slots=%d", slots)) slots = 4000;
    if (!$value$plusargs("burst=%d", burst)) burst = 24;
    if (!$value$plusargs("pause=%d", pause)) pause = 60;
    if (HANDLE_ROWS < COLLIDE_FIRST_ROW + COLLIDE_ROW_STEP * COLLIDE_BUCKETS + 1) begin
      error("collide: the table has too few rows");
    end
    find_collide_keys();
    $display("collide: keys found by cycle %0d, way-1 row %0d", cycle, collide_way1_row);

    // Fill the shared way-1 bucket and its partner
    for (int unsigned index = 0; index < 8; index++) begin
      plan_order(2'd0, TYPE_NEW, collide_coids[COLLIDE_BUCKETS][index], 48'h0001_0000_0100, 1);
      run_plans();
    end

    // Fill each way-0 bucket, then free its position 0
    for (int unsigned bucket = 0; bucket < COLLIDE_BUCKETS; bucket++) begin
      for (int unsigned index = 0; index < 4; index++) begin
        plan_order(2'(bucket % SESSIONS), TYPE_NEW, collide_coids[bucket][index],
                   48'h0001_0000_0100, 1);
        run_plans();
      end
    end
    for (int unsigned bucket = 0; bucket < COLLIDE_BUCKETS; bucket++) begin
      coid_key_t key;
      key = coid_key(2'(bucket % SESSIONS), collide_coids[bucket][0]);
      plan_end(2'(bucket % SESSIONS), coid_model[key].handle);
      run_plans();
      occupied[bucket] = 0;
    end
    if (coid_model.size() != 8 + 3 * COLLIDE_BUCKETS) error("collide: the fill did not land");
    $display("collide: %0d keys placed by cycle %0d, %0d parked removals so far", coid_model.size(),
             cycle, cover_parks);

    parks_before = cover_parks;
    collide_slots = 0;
    for (int unsigned slot_index = 0; slot_index < slots; slot_index++) begin
      int unsigned bucket;
      int unsigned ahead;
      plan_t plan;
      bucket = slot_index % COLLIDE_BUCKETS;
      ahead = (slot_index + COLLIDE_BUCKETS - COLLIDE_AGE) % COLLIDE_BUCKETS;
      plan = empty_plan(2'(bucket % SESSIONS));
      plan.ord_valid = 1;
      plan.ord_type = TYPE_NEW;
      plan.coid = collide_coids[bucket][4+(slot_index/COLLIDE_BUCKETS)%(COLLIDE_KEYS-4)];
      plan.pair = 48'h0001_0000_0100;
      plan.accept_mode = 1;
      if (occupied[ahead] && coid_model.exists(occupant[ahead])) begin
        handle_gen_t ending;
        ending = coid_model[occupant[ahead]];
        plan.exe_valid = 1;
        plan.exe_pair = 48'h7777_0000_0003;
        plan.silent_end = 1;
        plan.silent_handle = ending.handle;
        plan.delete_valid = 1;
        plan.delete_handle = ending.handle;
        plan.delete_generation = ending.generation;
        plan.delete_key = occupant[ahead];
        collide_slots++;
      end
      occupied[ahead] = 0;
      occupant[bucket] = coid_key(2'(bucket % SESSIONS), plan.coid);
      occupied[bucket] = 1;
      plan_queue.push_back(plan);
      while (plan_queue.size() > 0) step();
      if (slot_index % burst == burst - 1) repeat (pause) step();
      if (slot_index % 1000 == 999) begin
        $display("collide: %0d slots by cycle %0d, %0d parked removals, queue peak %0d, %0d refused",
                 slot_index + 1, cycle, cover_parks - parks_before, parked_peak,
                 seen_capacity_coid);
      end
    end
    run_plans();
    drain(40);

    // Every key must still be found or be gone as the model says
    foreach (collide_coids[bucket, index]) begin
      plan_order(2'(bucket == COLLIDE_BUCKETS ? 0 : bucket % SESSIONS), TYPE_CANCEL,
                 collide_coids[bucket][index], 48'h0001_0000_0100, 2);
    end
    run_plans();
    $display("collide: %0d slots with an insert and a delete, %0d parked removals, queue peak %0d",
             collide_slots, cover_parks - parks_before, parked_peak);
    $display("collide: removal budget peak %0d, %0d plans held off a RAM, stash peak %0d",
             load_peak, cover_budget_denials, stash_peak[1]);
    $display("collide: %0d client order ID capacity verdicts, %0d allowed by the capacity rule",
             seen_capacity_coid, allowed_capacity_coid);
    if (collide_slots < slots / 2) error("collide: too few slots met a delete");
    if (parked_peak < 5) error("collide: the removal queue did not fill past four");
    if (load_peak < 8) error("collide: the removal budget was never reached");
    if (cover_budget_denials == 0) error("collide: no new key was held off the slot RAMs");
    if (stash_peak[1] < 4) error("collide: the stash never filled");
    if (seen_capacity_coid == 0) error("collide: no order was refused for capacity");
  endtask

  // Pair churn on few slot RAMs. With +keys=own every live pair has a way-0 row of its own, which
  // sends every new entry to way 0, position 0 only when the table always starts there. By
  // default the pairs are pinned: they share one full way-1 bucket, and each live pair has a
  // way-0 bucket of its own whose other three positions hold fillers. The free position is 0
  // in the order lane's buckets and 1 in the execution lane's (every fourth bucket), whatever
  // the table's choice, so the two inserts of a slot never need one RAM.

  // A refusal of a new entry is allowed while removals wait, or when eight or more entries in use
  // share a row with the pair. An entry counts as in use up to three cycles after its free.
  function automatic bit pair_refusal_allowed(pair_t pair, longint ledger_cycle);
    int unsigned sharing;
    bit [95:0] key;
    if (pair_frees_since_quiet >= 5) return 1;
    key = {48'd0, pair};
    sharing = 0;
    foreach (pair_model[held]) begin
      if (held != pair && shares_row({48'd0, held}, key)) sharing++;
    end
    foreach (pair_freed_at[gone]) begin
      if (gone != pair && !pair_model.exists(gone) && pair_freed_at[gone] + 3 >= ledger_cycle &&
          shares_row({48'd0, gone}, key))
        sharing++;
    end
    if (sharing >= 8) rows_refusals++;
    return sharing >= 8;
  endfunction

  function automatic bit shares_row(bit [95:0] first, bit [95:0] second);
    return spec_row(first, 0, HANDLE_ROWS) == spec_row(second, 0, HANDLE_ROWS) ||
        spec_row(first, 1, HANDLE_ROWS) == spec_row(second, 1, HANDLE_ROWS);
  endfunction

  function automatic int unsigned park_row(pair_t pair);
    return spec_row({48'd0, pair}, 0, HANDLE_ROWS);
  endfunction

  // Scan pairs with the shared way-1 row until enough way-0 rows hold several of them
  task automatic find_pinned_pairs();
    int unsigned count[];
    int unsigned bucket_of[];
    pair_t found[$];
    int unsigned found_row[$];
    int unsigned rows_full;
    int unsigned rows_anchor;
    int unsigned buckets;
    longint scanned;
    count = new[HANDLE_ROWS];
    bucket_of = new[HANDLE_ROWS];
    foreach (count[row]) count[row] = 0;
    pin_way1_row = 9 % HANDLE_ROWS;
    rows_full = 0;
    rows_anchor = 0;
    scanned = 0;
    while (rows_anchor == 0 || rows_full < PIN_BUCKETS + 1) begin
      pair_t pair;
      int unsigned row0;
      pair = {16'h0055, 32'h2000_0000 + 32'(scanned)};
      scanned++;
      if (spec_row({48'd0, pair}, 1, HANDLE_ROWS) != pin_way1_row) continue;
      row0 = spec_row({48'd0, pair}, 0, HANDLE_ROWS);
      found.push_back(pair);
      found_row.push_back(row0);
      count[row0]++;
      if (count[row0] == PIN_KEYS) rows_full++;
      if (count[row0] == 8) rows_anchor++;
    end

    // Take the first row with eight pairs for the anchors, then whole buckets
    pin_anchor_row = HANDLE_ROWS;
    foreach (found_row[index]) begin
      if (pin_anchor_row == HANDLE_ROWS && count[found_row[index]] >= 8) begin
        pin_anchor_row = found_row[index];
      end
    end
    foreach (bucket_of[row]) bucket_of[row] = PIN_BUCKETS;
    buckets = 0;
    foreach (found_row[index]) begin
      int unsigned row;
      row = found_row[index];
      if (row != pin_anchor_row && count[row] >= PIN_KEYS && bucket_of[row] == PIN_BUCKETS
          && buckets < PIN_BUCKETS) begin
        bucket_of[row] = buckets;
        pin_rows[buckets] = row;
        buckets++;
      end
    end
    foreach (found[index]) begin
      if (found_row[index] == pin_anchor_row && pin_anchors.size() < 8) begin
        pin_anchors.push_back(found[index]);
      end else if (bucket_of[found_row[index]] < PIN_BUCKETS) begin
        pin_pool[bucket_of[found_row[index]]].push_back(found[index]);
      end
    end
    $display("park: %0d pairs scanned, way-1 row %0d, anchor row %0d, %0d buckets", scanned,
             pin_way1_row, pin_anchor_row, buckets);
  endtask

  // Fill the shared way-1 bucket, then each pinned bucket, and free position 0 of each
  task automatic pin_fill();
    pin_setup = pin_anchors;
    for (int unsigned bucket = 0; bucket < PIN_BUCKETS; bucket++) begin
      for (int unsigned index = 0; index < 4; index++) pin_setup.push_back(pin_pool[bucket][index]);
    end
    park_phase = 3;
    while (pin_setup.size() > 0) step();
    drain(40);
    foreach (pin_anchors[index]) begin
      if (!pair_present(pin_anchors[index])) error("park: an anchor pair was not opened");
    end
    for (int unsigned bucket = 0; bucket < PIN_BUCKETS; bucket++) begin
      bit released;
      released = 0;
      for (int unsigned index = 0; index < 4; index++) begin
        pair_t pair;
        pair = pin_pool[bucket][index];
        if (!pair_present(pair) || !pin_slot.exists(pair)) begin
          error($sformatf("park: filler %h is not in a slot RAM", pair));
        end else if (pin_slot[pair] == 32'(pin_exe_bucket(bucket)) && !released) begin
          pin_release.push_back(pair);
          released = 1;
        end
      end
      if (!released) error($sformatf("park: bucket %0d has no filler to free", bucket));
    end
    while (pin_release.size() > 0) step();
    drain(40);
    park_phase = 1;
    $display("park: %0d pairs placed by cycle %0d, position 0 or 1 of %0d buckets free",
             pair_model.size(), cycle, PIN_BUCKETS);
  endtask

  function automatic bit pin_exe_bucket(int unsigned bucket);
    return bucket % 4 == 3;
  endfunction

  // Pick a pair whose way-0 row no live pair uses, from the lane's own buckets when pinned
  function automatic bit fresh_pair(output pair_t pair, input bit exe_lane);
    if (park_pinned) begin
      int unsigned first;
      first = random_below(PIN_BUCKETS);
      for (int unsigned offset = 0; offset < PIN_BUCKETS; offset++) begin
        int unsigned bucket;
        int unsigned size;
        int unsigned pick;
        bucket = (first + offset) % PIN_BUCKETS;
        if (pin_exe_bucket(bucket) != exe_lane) continue;
        size = pin_pool[bucket].size();
        pick = random_below(size);
        if (park_row_used.exists(pin_rows[bucket])) continue;
        for (int unsigned tries = 0; tries < size; tries++) begin
          pair = pin_pool[bucket][(pick+tries)%size];
          if (!pair_present(pair)) begin
            park_row_used[pin_rows[bucket]] = 1;
            park_freed.delete(pair);
            return 1;
          end
        end
      end
      return 0;
    end
    do begin
      pair = {16'($urandom()), $urandom()};
    end while (park_row_used.exists(park_row(pair)) || pair_present(pair) || park_freed.exists(pair));
    park_row_used[park_row(pair)] = 1;
    return 1;
  endfunction

  // Fill a slot by the slot rule, each session completing a record every six cycles
  task automatic park_slot(ref slot_t s, input longint at);
    pair_t pair;
    if (!s.slot_valid || at < park_next[s.session] + 1) return;
    park_next[s.session] += 6;
    park_coid++;
    s.ord_valid = 1;
    s.coid = park_coid;
    s.exe_valid = 1;

    // Open and free the pinned setup
    if (park_phase == 3) begin
      s.ord_valid = 0;
      s.exe_valid = 0;
      if (pin_setup.size() > 0) begin
        s.ord_valid = 1;
        s.ord_type = TYPE_REPLACE;
        s.accept_mode = 1;
        {s.account, s.instrument} = pin_setup.pop_front();
      end else if (pin_release.size() > 0) begin
        s.exe_valid = 1;
        {s.exe_account, s.exe_instrument} = pin_release.pop_front();
        s.want_free = 1;
      end
      return;
    end

    // Look freed pairs up again after the churn
    if (park_phase == 2) begin
      if (park_sweep.size() == 0) begin
        s.ord_valid = 0;
        s.exe_valid = 0;
        return;
      end
      s.ord_type = TYPE_CANCEL;
      s.accept_mode = 2;
      {s.account, s.instrument} = park_sweep.pop_front();
      if (park_sweep.size() > 0) {s.exe_account, s.exe_instrument} = park_sweep.pop_front();
      else {s.exe_account, s.exe_instrument} = {s.account, s.instrument};
      return;
    end

    // Open a new pair on the order lane, or look up a pair freed a moment ago
    if (!(park_recent.size() > 0 && chance(15)) && fresh_pair(pair, 0)) begin
      s.ord_type = TYPE_REPLACE;
      s.accept_mode = 1;
      {s.account, s.instrument} = pair;
      s.fresh_ord = 1;
    end else if (park_recent.size() > 0) begin
      s.ord_type = TYPE_CANCEL;
      s.accept_mode = 2;
      {s.account, s.instrument} = park_recent[random_below(park_recent.size())];
      park_stale_lookups++;
    end else begin
      s.ord_valid = 0;
    end

    // Close the oldest pair, or open one with a fill
    if (park_held.size() > 0 && chance(park_held.size() > park_target ? 90 : 25)) begin
      pair = park_held.pop_front();
      {s.exe_account, s.exe_instrument} = pair;
      s.want_free = 1;
    end else if (fresh_pair(pair, 1)) begin
      {s.exe_account, s.exe_instrument} = pair;
      s.fill = 1;
      s.fresh_exe = 1;
    end else begin
      s.exe_valid = 0;
    end
  endtask

  // Follow the slot's pairs at L
  task automatic park_ledger(slot_t s, bit exe_alloc, bit ord_alloc);
    pair_t exe_pair;
    pair_t ord_pair;
    exe_pair = {s.exe_account, s.exe_instrument};
    ord_pair = {s.account, s.instrument};
    if (s.fresh_exe) begin
      if (exe_alloc) begin
        park_held.push_back(exe_pair);
        park_inserts++;
      end else begin
        park_row_used.delete(park_row(exe_pair));
      end
    end
    if (s.fresh_ord) begin
      if (ord_alloc) begin
        park_held.push_back(ord_pair);
        park_inserts++;
      end else begin
        park_row_used.delete(park_row(ord_pair));
      end
    end
    if (s.want_free) begin
      if (pair_present(exe_pair)) begin
        error($sformatf("pair %h not freed", exe_pair));
      end else begin
        park_frees++;
        park_freed[exe_pair] = 1;
        park_row_used.delete(park_row(exe_pair));
        park_recent.push_back(exe_pair);
        if (park_recent.size() > 64) void'(park_recent.pop_front());
      end
    end
  endtask

  task automatic run_park();
    longint started;
    string keys;
    random_traffic = 0;
    if (!$value$plusargs("keys=%s", keys)) keys = "pinned";
    park_pinned = keys != "own";
    if (!$value$plusargs("held=%d", park_target)) park_target = park_pinned ? 48 : 160;
    while (init_busy) step();
    $display("park: %0d cycles of pair churn, %s keys, about %0d pairs held", run_cycles, keys,
             park_target);
    for (int session = 0; session < SESSIONS; session++) park_next[session] = cycle + session;
    park_coid = 64'h4000_0000;
    if (park_pinned) begin
      find_pinned_pairs();
      pin_fill();
      for (int session = 0; session < SESSIONS; session++) park_next[session] = cycle + session;
    end
    started = cycle;
    park_phase = 1;
    while (cycle - started < run_cycles) begin
      step();
      if ((cycle - started) % 5000 == 0) begin
        $display("park: cycle %0d, %0d opened, %0d freed, %0d held, queue peak %0d, %0d denials",
                 cycle, park_inserts, park_frees, park_held.size(), pair_parked_peak,
                 pair_budget_denials);
      end
    end
    park_phase = 0;
    drain(40);

    // Look every freed and held pair up again
    foreach (park_freed[pair]) park_sweep.push_back(pair);
    foreach (park_held[index]) park_sweep.push_back(park_held[index]);
    $display("park: looking up %0d pairs at cycle %0d", park_sweep.size(), cycle);
    park_phase = 2;
    while (park_sweep.size() > 0) step();
    park_phase = 0;
    drain(40);

    $display("park: %0d opened, %0d freed, %0d lookups of fresh frees, %0d parks, queue peak %0d",
             park_inserts, park_frees, park_stale_lookups, pair_parks, pair_parked_peak);
    $display("park: budget peak %0d, %0d plans held off the slot RAMs, %0d refusals and %0d full reports allowed",
             pair_load_peak, pair_budget_denials, allowed_capacity_positions, allowed_exe_full);
    $display("park: %0d refusals allowed by eight entries sharing a row", rows_refusals);
    if (park_frees < run_cycles / 4) error("park: fewer frees than one in four cycles");
    if (park_pinned && pair_parked_peak < 5) error("park: the removal queue did not fill past four");
    if (park_pinned && pair_budget_denials == 0) error("park: no new entry was held off the slot RAMs");
  endtask

  task automatic run_delete();
    string part;
    random_traffic = 0;
    if (!$value$plusargs("part=%s", part)) part = "all";
    if (part == "all" || part == "late") delete_late();
    if (part == "all") reset_all(3);
    if (part == "all" || part == "repeated") delete_repeated();
    if (part == "all" || part == "behind") delete_behind();
  endtask

  initial begin
    int unsigned resets_done;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("phantom=%d", phantom_percent)) phantom_percent = 0;
    if (scenario == "reset") reset_count = 3;
    void'($urandom(seed));
    $display("lookup test %s, %0d instruments, %0d handles, seed %0d", scenario, NUM_INSTRUMENTS,
             NUM_HANDLES, seed);
    pool_coid = 3 * NUM_HANDLES;
    pool_pair_accounts = 4;
    pool_pair_instruments = (NUM_HANDLES < 64) ? 4 : NUM_HANDLES / 8;
    pool_instruments = (NUM_INSTRUMENTS < 64) ? 8 : 64;
    extra_instruments = (NUM_INSTRUMENTS < 64) ? 4 : 16;
    order_percent = 70;
    exe_percent = 70;
    garbage_percent = 5;
    accept_percent = 80;
    end_percent = 60;
    free_percent = 30;
    fill_percent = 60;
    send_deletes = 1;
    silent_percent = 0;
    reissue_percent = 0;
    late_percent = 20;
    delay_percent = 30;
    if (scenario != "reset") reset_count = 0;
    void'($value$plusargs("resets=%d", reset_count));
    errors = 0;
    cmd.req_valid = 1'b0;
    cmd.req_op = '0;
    cmd.req_id = '0;
    cmd.req_index = '0;

    if (scenario != "evict" && scenario != "capacity" && scenario != "full"
        && scenario != "full_rate") begin
      queue_instrument_setup(pool_instruments);
    end
    reset_all(5);
    random_traffic = 1;
    if (scenario == "churn") begin
      // Delay some deletes past the reuse of their handle and send others twice
      send_deletes = 0;
      silent_percent = 30;
      reissue_percent = 20;
      late_percent = 40;
      delay_percent = 100;
      pool_coid = NUM_HANDLES;
    end
    if (scenario == "load") begin
      // Insert and delete at the full rate of four sessions
      order_percent = 100;
      exe_percent = 100;
      garbage_percent = 0;
      accept_percent = 100;
      end_percent = 100;
      free_percent = 0;
      late_percent = 0;
    end
    if (scenario == "race") begin
      send_deletes = 0;
      if (!$value$plusargs("silent=%d", silent_percent)) silent_percent = 100;
      pool_coid = 3;
      build_race_coids();
      if (NUM_HANDLES >= 32) build_race_pairs();
    end

    case (scenario)
      "random", "race", "reset", "churn", "load": begin
        resets_done = 0;
        run_random(run_cycles / (reset_count + 1));
        while (resets_done < reset_count) begin
          $display("random: reset in mid-traffic at cycle %0d", cycle);
          // Request a command in the first cycle after reset
          queue_instrument_setup(pool_instruments);
          reset_all(3);
          resets_done++;
          run_random(run_cycles / (reset_count + 1));
        end
        drain(40);
        if (scenario == "race" && (cover_inplace == 0 || cover_stale_delete == 0
            || (NUM_HANDLES < 32 && cover_race == 0) || (NUM_HANDLES >= 32 && moves[2] == 0))) begin
          error("free-position race, stale overwrite or late delete not seen");
        end
        if (scenario == "churn" && (cover_reused_delete == 0 || cover_reissued_delete == 0
            || cover_stale_delete == 0 || cover_retry_removals == 0)) begin
          error("late, reissued or stale deletes not seen");
        end
        if (scenario == "load" && deletes_sent * 3 < cycle - INIT_CYCLES) begin
          error("deletes fell below two in every six cycles");
        end
        if (scenario == "random" && NUM_HANDLES < 64
            && (cover_combination_split == 0 || cover_exe_full == 0)) begin
          error("capacity corner cases not seen");
        end
        if (scenario == "reset" && (resets_done == 0 || cover_first_cycle_requests != resets_done + 1))
        begin
          error("no reset in mid-traffic, or no request in the first cycle after it");
        end
      end
      "evict": begin
        run_evict();
        if (cover_move_lookups == 0 || cover_victim_lookups == 0 || cover_decide_lookups == 0
            || cover_stash_lookups == 0) begin
          error("lookups did not meet their key in every phase of a chain step");
        end
      end
      "capacity": run_capacity();
      "stale": run_stale();
      "delete": run_delete();
      "full": run_full();
      "full_rate": run_full_rate();
      "collide": run_collide();
      "park": run_park();
      default: error({"unknown scenario ", scenario});
    endcase

    $display("coverage: %0d lookups checked, %0d commands, %0d stash lookups, %0d during a move",
             lookups_checked, commands_done, cover_stash_lookups, cover_move_lookups);
    $display("coverage: %0d free-position races, %0d in-place inserts, %0d capacity verdicts",
             cover_race, cover_inplace, cover_capacity_positions);
    $display("coverage: %0d split combinations, %0d position-full reports",
             cover_combination_split, cover_exe_full);
    $display(
        "coverage: lookups of a moving key %0d in the stash, %0d at its decision, %0d as a victim",
        cover_stash_lookups, cover_decide_lookups, cover_victim_lookups);
    $display(
        "coverage: chain moves %0d/%0d/%0d, stash peak %0d/%0d/%0d (instrument/order ID/positions)",
        moves[0], moves[1], moves[2], stash_peak[0], stash_peak[1], stash_peak[2]);
    $display("coverage: %0d requests in the first cycle after reset, %0d late deletes ignored",
             cover_first_cycle_requests, cover_stale_delete);
    $display("coverage: %0d client order ID capacity verdicts", cover_capacity_coid);
    $display("coverage: %0d deletes after their handle was reused, %0d deletes sent twice",
             cover_reused_delete, cover_reissued_delete);
    $display("coverage: %0d entries removed by a keyed retry", cover_retry_removals);
    $display("coverage: %0d order ID chain moves in the cycle of an insert", cover_held_moves);
    $display("coverage: %0d order ID deletes, removal queue peak %0d", deletes_sent, parked_peak);
    if (lookups_checked == 0) error("no lookup was checked");
    if (errors == 0) begin
      string name;
      if (!$value$plusargs("test=%s", name)) name = {"lookup_", scenario};
      $display("TEST PASSED %s", name);
    end
    $finish;
  end

  // Watchdog
  initial begin
    longint limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 2_000_000;
    repeat (limit) @(posedge clk);
    $display("ERROR watchdog expired after %0d cycles", limit);
    $finish;
  end

endmodule
