// Exposure unit testbench

module tb_szp_exposure #(
    parameter int unsigned NUM_SESSIONS = 4,
    parameter int unsigned NUM_ACCOUNTS = 16,
    parameter int unsigned NUM_HANDLES  = 64
);
  import szp_pkg::*;
  import tb_szp_exposure_model_pkg::*;

  localparam int unsigned L = STAGE_LEDGER;
  localparam int unsigned DEPTH = L + 4;
  localparam int unsigned READBACK_DELAY = 3;
  localparam int unsigned INSTRUMENT_BASE = 1000;
  localparam logic [1:0] READ_ACCOUNT_LEDGER = 2'd0;
  localparam logic [1:0] READ_POSITION_LEDGER = 2'd1;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic init_busy;
  always #5 clk = ~clk;

  szp_slot_if slot_bus (.clk(clk));
  szp_lookup_if lookup (.clk(clk));
  szp_limit_read_if #(.INDEX_W(ACCOUNT_FIELD_W)) account_limits (.clk(clk));
  szp_limit_read_if #(.INDEX_W(INSTRUMENT_INDEX_W)) instrument_limits (.clk(clk));
  szp_order_ctx_if order_ctx (.clk(clk));
  szp_exec_delta_if exec_delta (.clk(clk));
  szp_ledger_if ledger (.clk(clk));
  szp_verdict_if verdict (.clk(clk));
  szp_hash_update_if hash_update (.clk(clk));
  szp_readback_if readback (.clk(clk));

  szp_exposure #(
      .NUM_ACCOUNTS(NUM_ACCOUNTS),
      .NUM_HANDLES (NUM_HANDLES)
  ) dut (
      .clk(clk),
      .rst(rst),
      .slot(slot_bus),
      .lookup(lookup),
      .account_limits(account_limits),
      .instrument_limits(instrument_limits),
      .order_ctx(order_ctx),
      .exec_delta(exec_delta),
      .ledger(ledger),
      .verdict(verdict),
      .hash_update(hash_update),
      .readback(readback),
      .init_busy(init_busy)
  );

  // Test state
  string test_name;
  int unsigned seed;
  int errors = 0;
  int cycle = 0;
  int max_cycles = 200000;
  ledger_model model;
  slot_t pipe[DEPTH];
  slot_t script[$];
  int next_id = 0;
  bit traffic_on = 0;
  bit check_all_combos = 1;
  int pair_space = 4;
  int account_space = 4;
  int order_chance = 70;
  int exec_chance = 50;
  int reject_chance = 20;
  int variant_chance = 10;
  int malformed_chance = 3;
  bit wide_values = 0;
  bit top_fills = 0;
  bit stepping = 0;
  bit idle_noise = 0;
  int trace_id = -1;

  // Limits the testbench table holds
  typedef struct {
    bit enabled;
    logic [NOTIONAL_W-1:0] open_buy;
    logic [NOTIONAL_W-1:0] open_sell;
    logic [NOTIONAL_W-1:0] net_long;
    logic [NOTIONAL_W-1:0] net_short;
    logic [NOTIONAL_W-1:0] gross;
  } limits_t;
  limits_t limits_table[int];
  logic [POSITION_W-1:0] max_long_table[int];
  logic [POSITION_W-1:0] max_short_table[int];

  // Readbacks awaiting their response
  typedef struct {
    int due;
    bit hit;
    logic [511:0] data;
    string what;
  } expected_read_t;
  expected_read_t reads[$];
  slot_t decided[string];

  // Coverage counts
  int combo_seen[4];
  int accepted = 0;
  int rejected = 0;
  int frees = 0;
  int same_slot = 0;
  int reads_checked = 0;
  int verdicts_checked = 0;
  int reducing_seen = 0;
  int variants_taken = 0;
  int variants_dropped = 0;

  function automatic void error(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // Random helpers
  function automatic int pick(int limit);
    return (limit <= 0) ? 0 : int'($urandom_range(limit - 1, 0));
  endfunction

  function automatic bit chance(int percent);
    return pick(100) < percent;
  endfunction

  function automatic logic [NOTIONAL_W-1:0] random_notional(logic [NOTIONAL_W-1:0] scale);
    logic [NOTIONAL_W-1:0] value;
    value = {$urandom(), $urandom(), $urandom()};
    return (scale == 0) ? '0 : value % scale;
  endfunction

  // Limits of an account as the next read returns them
  function automatic void attach_limits(ref slot_t s);
    limits_t lim;
    lim = '{default: 0};
    if (limits_table.exists(s.ord_account)) lim = limits_table[s.ord_account];
    s.enabled = lim.enabled;
    s.limit_open_buy = lim.open_buy;
    s.limit_open_sell = lim.open_sell;
    s.limit_net_long = lim.net_long;
    s.limit_net_short = lim.net_short;
    s.limit_gross = lim.gross;
    s.max_long = max_long_table.exists(s.ord_instrument) ? max_long_table[s.ord_instrument] : '1;
    s.max_short = max_short_table.exists(s.ord_instrument) ? max_short_table[s.ord_instrument] : '1;
  endfunction

  // Random traffic for one slot
  function automatic slot_t random_slot();
    slot_t s;
    logic [NOTIONAL_W-1:0] scale;
    s = slots::empty();
    scale = wide_values ? {2'b0, {94{1'b1}}} : 96'd20000;
    if (chance(order_chance)) begin
      s.ord_valid   = 1;
      s.ord_account = pick(account_space + 1);
      if (s.ord_account == account_space) s.ord_account = chance(50) ? NUM_ACCOUNTS + pick(3) : 0;
      s.ord_instrument = INSTRUMENT_BASE + pick(pair_space);
      s.ord_reason = chance(malformed_chance) ? REASON_SEQUENCE : REASON_NONE;
      case (pick(
          10
      ))
        0: begin
          s.risk_check = 0;
        end
        1: begin
          s.risk_check = 1;
        end
        default: begin
          s.risk_check = 1;
          s.reserve = random_notional(scale);
          s.reserve_qty = wide_values ? {$urandom(), $urandom()} >> pick(40) : 64'(pick(300));
        end
      endcase
      s.sell = chance(50);
      s.other_reason = chance(reject_chance) ? REASON_MAX_QUANTITY : REASON_NONE;
      s.ord_write_valid_junk = chance(50);
      attach_limits(s);
    end else if (chance(5)) begin
      s.rb_valid = 1;
      s.rb_table = chance(50) ? READ_POSITION_LEDGER : READ_ACCOUNT_LEDGER;
      s.rb_index = pick(account_space);
      s.rb_key   = INSTRUMENT_BASE + pick(pair_space);
    end
    if (chance(exec_chance)) begin
      s.exe_valid   = 1;
      s.exe_account = pick(account_space);
      if (chance(3)) s.exe_account = NUM_ACCOUNTS + pick(2);
      s.exe_instrument = INSTRUMENT_BASE + pick(pair_space);
      s.exe_reason = chance(malformed_chance) ? REASON_MALFORMED_KEEP : REASON_NONE;
      s.exe_sell = chance(50);
      case (pick(
          6
      ))
        0, 1, 2: s.exe_type = chance(50) ? EXEC_FILL : EXEC_PARTIAL_FILL;
        3: s.exe_type = EXEC_CANCELLED;
        4: s.exe_type = EXEC_ACK;
        default: s.exe_type = EXEC_REPLACED;
      endcase
      s.fill_qty   = wide_values ? $urandom() : 1 + pick(200);
      s.fill_price = wide_values ? {$urandom(), $urandom()} : 64'(1 + pick(100));

      // Lean each account to one side with the largest fills, so that its sums reach an end
      if (top_fills) begin
        s.fill_qty = '1;
        s.fill_price = chance(80) ? {1'b0, {63{1'b1}}} : 64'(1 + pick(100));
        s.exe_sell = chance(s.exe_account % 2 == 1 ? 25 : 75);
      end
      if (chance(20)) s.fill_price = -s.fill_price;
      // Flatten the position now and then
      if (is_fill(s.exe_type) && chance(30) && model.exists(s.exe_account, s.exe_instrument)) begin
        wide_t position;
        position = model.pairs[pair_key(s.exe_account, s.exe_instrument)].position;
        if (position != 0 && wabs(position) < (wide_t'(1) <<< 32)) begin
          s.exe_sell = position > 0;
          s.fill_qty = QTY_W'(wabs(position));
        end
      end
    end
    return s;
  endfunction

  // Releases are chosen when the report reaches stage 8, never above what is open
  function automatic slot_t choose_release(slot_t s, slot_t one, slot_t two);
    wide_t open_qty;
    wide_t open_notional;
    longint key;
    account_t acct;
    if (s.fixed_release) begin
      s.apply = s.exe_valid;
      return s;
    end
    s.apply = 0;
    s.release_amount = '0;
    s.release_qty = '0;
    s.release_alt_on = '0;
    s.release_alt_amount = '0;
    s.release_alt_qty = '0;
    if (!(s.exe_valid && s.exe_reason == REASON_NONE)) return s;
    if (s.exe_type == EXEC_ACK) return s;
    s.apply = 1;
    key = pair_key(s.exe_account, s.exe_instrument);
    open_qty = 0;
    if (model.pairs.exists(key)) begin
      open_qty = s.exe_sell ? model.pairs[key].open_sell : model.pairs[key].open_buy;
    end
    acct = model.account(s.exe_account);
    open_notional = s.exe_sell ? acct.open_sell : acct.open_buy;
    for (int k = 0; k < 2; k++) begin
      slot_t ahead;
      ahead = (k == 0) ? one : two;
      if (ahead.exe_valid && ahead.exe_reason == REASON_NONE && ahead.apply
          && ahead.exe_sell == s.exe_sell && ahead.exe_account == s.exe_account) begin
        open_notional -= wide_t'({64'd0, (ahead.release_alt_amount > ahead.release_amount)
            ? ahead.release_alt_amount : ahead.release_amount});
        if (ahead.exe_instrument == s.exe_instrument) begin
          open_qty -= wide_t'({96'd0, (ahead.release_alt_qty > ahead.release_qty)
              ? ahead.release_alt_qty : ahead.release_qty});
        end
      end
    end
    if (open_qty > 0 && !is_fill(s.exe_type) || open_qty > 0 && chance(40)) begin
      s.release_qty = chance(60) ? POSITION_W'(open_qty) : POSITION_W'(open_qty / 2);
    end
    if (open_notional > 0 && chance(70)) begin
      s.release_amount = chance(50) ? NOTIONAL_W'(open_notional) : NOTIONAL_W'(open_notional / 3);
    end

    // Another release for the outcome of a replace one or two slots ahead
    if (chance(variant_chance)) begin
      s.release_alt_on = chance(50) ? 2'b01 : 2'b10;
      if (open_qty > 0) s.release_alt_qty = POSITION_W'(open_qty / wide_t'(1 + pick(3)));
      if (open_notional > 0) begin
        s.release_alt_amount = NOTIONAL_W'(open_notional / wide_t'(1 + pick(3)));
      end
    end
    return s;
  endfunction

  // Next slot from the script or from random traffic
  function automatic slot_t next_slot();
    slot_t s;
    if (script.size() > 0) begin
      if (script[0].cycle > 0) begin
        script[0].cycle--;
        s = slots::empty();
      end else begin
        s = script.pop_front();
        if (s.ord_valid) attach_limits(s);
      end
    end else if (traffic_on) begin
      s = random_slot();
    end else begin
      s = slots::empty();
    end
    if (idle_noise) add_idle_noise(s);
    s.id = next_id++;
    s.cycle = cycle + 1;
    return s;
  endfunction

  // Fill the fields of idle lanes with another record's values, as the slot bus may hold them
  function automatic void add_idle_noise(ref slot_t s);
    if (!s.ord_valid && !s.rb_valid) begin
      s.ord_account = pick(account_space);
      s.ord_instrument = INSTRUMENT_BASE + pick(pair_space);
      s.sell = chance(50);
    end
    if (!s.exe_valid) begin
      s.exe_account = pick(account_space);
      s.exe_instrument = INSTRUMENT_BASE + pick(pair_space);
      s.exe_type = chance(50) ? EXEC_FILL : EXEC_PARTIAL_FILL;
      s.exe_sell = chance(50);
      s.fill_qty = 1 + pick(500);
      s.fill_price = PRICE_W'(1 + pick(5000));
    end
  endfunction

  // Expected verdicts for every accept combination of the two slots ahead
  function automatic slot_t expect_verdicts(slot_t x, slot_t one, slot_t two);
    for (int c = 0; c < 4; c++) begin
      ledger_model trial;
      slot_t a;
      slot_t b;
      slot_t own;
      trial = model.copy();
      a = slots::settle(two, pipe[L].accept, pipe[L+1].accept);
      b = slots::settle(one, c[1], pipe[L].accept);
      own = slots::settle(x, c[0], c[1]);
      trial.apply_exec(a);
      trial.apply_order(a, c[1]);
      trial.apply_exec(b);
      trial.apply_order(b, c[0]);
      trial.apply_exec(own);
      x.expected[c] = trial.evaluate(own);
    end
    x.expected_valid = x.ord_valid;
    return x;
  endfunction

  // Readback data the model expects
  function automatic expected_read_t expect_read(slot_t s);
    expected_read_t r;
    account_t acct;
    pair_t entry;
    longint key;
    r.due  = cycle + 1 + READBACK_DELAY;
    r.data = '0;
    r.what = (s.rb_table == READ_POSITION_LEDGER) ? "positions" : "account";
    if (s.rb_table == READ_ACCOUNT_LEDGER) begin
      r.hit = s.rb_index < NUM_ACCOUNTS;
      if (r.hit) begin
        acct = model.account(int'(s.rb_index));
        r.data[0+:104] = acct.open_buy[103:0];
        r.data[128+:104] = acct.open_sell[103:0];
        r.data[256+:128] = acct.net[127:0];
        r.data[384+:104] = acct.gross[103:0];
      end
    end else begin
      key   = pair_key(int'(s.rb_index), int'(s.rb_key));
      r.hit = model.pairs.exists(key);
      if (r.hit) begin
        entry = model.pairs[key];
        r.data[0+:64] = entry.position[63:0];
        r.data[64+:64] = entry.open_buy[63:0];
        r.data[128+:64] = entry.open_sell[63:0];
        r.data[256+:128] = entry.net[127:0];
      end
    end
    return r;
  endfunction

  // Ledger stage of a slot, decided one cycle before it reaches L
  function automatic slot_t commit(slot_t s);
    longint key;
    bit order_needs;
    if (s.release_alt_on != '0) begin
      if ((s.release_alt_on[0] && pipe[L].accept) || (s.release_alt_on[1] && pipe[L+1].accept)) begin
        variants_taken++;
      end else begin
        variants_dropped++;
      end
    end
    s = slots::settle(s, pipe[L].accept, pipe[L+1].accept);
    model.apply_exec(s);
    if (s.free_valid) frees++;
    key = pair_key(s.ord_account, s.ord_instrument);
    order_needs = s.ord_valid && s.ord_reason == REASON_NONE && s.risk_check;
    if (model.pairs.exists(key)) begin
      s.ord_write_valid = order_needs || s.ord_write_valid_junk;
      s.ord_write_index = model.pairs[key].index;
    end else begin
      s.ord_write_valid = order_needs;
      s.ord_write_index = (model.free_list.size() > 0) ? model.free_list[0] : 0;
    end
    if (s.rb_valid) reads.push_back(expect_read(s));
    model.apply_order(s, s.accept);
    if (s.tag != "") decided[s.tag] = s;
    return s;
  endfunction

  // Lookup answer for a slot's pair
  function automatic void locate(int account, int instrument, output bit hit, output int index);
    longint key;
    key   = pair_key(account, instrument);
    hit   = model.pairs.exists(key);
    index = hit ? model.pairs[key].index : pick(NUM_HANDLES);
  endfunction

  // Drive the unit's inputs for the coming cycle
  task automatic drive();
    order_rec_t ord;
    exec_rec_t exe;
    instrument_limits_t instrument;
    limits_t lim;
    account_limits_t entry;
    bit hit;
    int index;
    slot_t s;

    // Slot
    s = pipe[0];
    ord = '0;
    exe = '0;
    ord.msg_type = TYPE_NEW;
    ord.account = ACCOUNT_FIELD_W'(s.rb_valid ? int'(s.rb_index) : s.ord_account);
    ord.instrument = s.ord_instrument;
    ord.side = s.sell ? SIDE_SELL : SIDE_BUY;
    exe.msg_type = s.exe_type;
    exe.account = ACCOUNT_FIELD_W'(s.exe_account);
    exe.instrument = s.exe_instrument;
    exe.side = s.exe_sell ? SIDE_SELL : SIDE_BUY;
    exe.last_qty = s.fill_qty;
    exe.last_price = s.fill_price;
    slot_bus.slot_valid <= s.ord_valid || s.exe_valid || s.rb_valid;
    slot_bus.session <= SESSION_W'(cycle % NUM_SESSIONS);
    slot_bus.ord_valid <= s.ord_valid;
    slot_bus.ord <= ord;
    slot_bus.ord_reason <= reason_e'(s.ord_reason);
    slot_bus.ord_launch <= '0;
    slot_bus.ord_epoch <= 64'(cycle);
    slot_bus.exe_valid <= s.exe_valid;
    slot_bus.exe <= exe;
    slot_bus.exe_reason <= reason_e'(s.exe_reason);
    slot_bus.exe_launch <= '0;
    slot_bus.rb_valid <= s.rb_valid;
    slot_bus.rb_table <= s.rb_table;
    slot_bus.rb_index <= s.rb_index;
    slot_bus.rb_key <= s.rb_key;

    // Lookup at stage 3, either as sampled at the slot or as it stands now
    s = pipe[3];
    if (s.snapshot_lookup) begin
      lookup.ord_ai_hit   <= s.ord_hit_snapshot;
      lookup.ord_ai_index <= AI_INDEX_W'(s.ord_index_snapshot);
      lookup.exe_ai_hit   <= s.exe_hit_snapshot;
      lookup.exe_ai_index <= AI_INDEX_W'(s.exe_index_snapshot);
    end else begin
      if (s.rb_valid) locate(int'(s.rb_index), int'(s.rb_key), hit, index);
      else locate(s.ord_account, s.ord_instrument, hit, index);
      lookup.ord_ai_hit   <= hit;
      lookup.ord_ai_index <= AI_INDEX_W'(index);
      locate(s.exe_account, s.exe_instrument, hit, index);
      lookup.exe_ai_hit   <= hit;
      lookup.exe_ai_index <= AI_INDEX_W'(index);
    end
    lookup.ord_instr_hit <= 1'b1;
    lookup.ord_instr_index <= '0;
    lookup.ord_coid_hit <= 1'b0;
    lookup.ord_coid_handle <= '0;
    lookup.ord_coid_generation <= '0;
    for (int c = 0; c < 4; c++) lookup.ord_reason[c] <= REASON_NONE;

    // Account limits two cycles after the read
    s = pipe[2];
    entry = '0;
    entry.flags[ACCOUNT_FLAG_ENABLED] = s.enabled;
    entry.open_buy = s.limit_open_buy;
    entry.open_sell = s.limit_open_sell;
    entry.net_long = s.limit_net_long;
    entry.net_short = s.limit_net_short;
    entry.gross = s.limit_gross;
    account_limits.rd_data <= s.ord_valid ? entry : {$urandom(), $urandom(), 448'd0};

    // Instrument limits at stage 5
    s = pipe[5];
    instrument = '0;
    instrument.max_long = s.max_long;
    instrument.max_short = s.max_short;
    instrument_limits.rd_en <= 1'b0;
    instrument_limits.rd_index <= '0;
    instrument_limits.rd_epoch <= '0;
    instrument_limits.rd_data <= LIMIT_ENTRY_W'(instrument);

    // Order and execution deltas at stage 8
    s = pipe[8];
    order_ctx.risk_check <= s.ord_valid && s.risk_check;
    order_ctx.sell <= s.sell;
    order_ctx.reserve_delta <= s.risk_check ? s.reserve : '0;
    order_ctx.qty_delta <= s.risk_check ? s.reserve_qty : '0;
    exec_delta.apply <= s.apply;
    exec_delta.sell <= s.exe_sell;
    exec_delta.release_notional <= s.release_amount;
    exec_delta.release_qty <= s.release_qty;
    exec_delta.release_alt_on <= s.release_alt_on;
    exec_delta.release_notional_alt <= s.release_alt_amount;
    exec_delta.release_qty_alt <= s.release_alt_qty;
    exec_delta.fill <= s.exe_valid && s.exe_reason == REASON_NONE && is_fill(s.exe_type);
    exec_delta.fill_qty <= s.fill_qty;
    exec_delta.fill_notional <= NOTIONAL_W'(notional_of(s.fill_price, s.fill_qty));
    exec_delta.anomaly <= '0;

    // Positions verdict of the execution lane at stage 9
    s = pipe[9];
    lookup.exe_position_full <= s.full;

    // Ledger stage
    s = pipe[L];
    ledger.slot_valid <= s.ord_valid || s.exe_valid || s.rb_valid;
    ledger.session <= '0;
    ledger.ord_valid <= s.ord_valid;
    ledger.ord_accept <= s.accept;
    ledger.ord_reason <= reason_e'(s.selected);
    ledger.exe_valid <= s.exe_valid;
    lookup.exe_ai_write_valid <= s.exe_write_valid;
    lookup.exe_ai_write_index <= AI_INDEX_W'(s.exe_write_valid ? s.exe_write_index : pick(
        NUM_HANDLES
    ));
    lookup.ord_ai_write_valid <= s.ord_write_valid;
    lookup.ord_ai_write_index <= AI_INDEX_W'(s.ord_write_index);
    order_ctx.handle <= '0;
    order_ctx.generation <= '0;
  endtask

  // Check what the unit presented in the cycle that ends now
  task automatic check_outputs();
    slot_t s;

    // Verdicts at stage 9
    s = pipe[9];
    if (s.expected_valid) begin
      verdicts_checked++;
      for (int c = 0; c < 4; c++) begin
        if ((check_all_combos || c == selected_combo()) && verdict.reason[c] !== s.expected[c]) begin
          error($sformatf(
                "slot %0d %s combination %0d: reason %0d, model %0d",
                s.id,
                s.tag,
                c,
                verdict.reason[c],
                s.expected[c]
                ));
        end
      end
    end

    // Free of a flat entry at L
    s = pipe[L];
    if (hash_update.ai_free_valid !== s.free_valid) begin
      error($sformatf("slot %0d: free %0b, model %0b", s.id, hash_update.ai_free_valid, s.free_valid
            ));
    end else if (s.free_valid) begin
      if (hash_update.ai_free_index !== AI_INDEX_W'(s.free_index)
          || hash_update.ai_free_account !== ACCOUNT_FIELD_W'(s.exe_account)
          || hash_update.ai_free_instrument !== s.exe_instrument) begin
        error(
            $sformatf(
            "slot %0d: free of index %0d, model %0d", s.id, hash_update.ai_free_index, s.free_index
            ));
      end
    end

    // Readback responses
    if (readback.resp_valid === 1'b1) begin
      if (reads.size() == 0) begin
        error("readback response with no request");
      end else begin
        expected_read_t r;
        r = reads.pop_front();
        reads_checked++;
        if (r.due != cycle) error($sformatf("readback response at %0d, due %0d", cycle, r.due));
        if (readback.resp_hit !== r.hit || readback.resp_data !== r.data) begin
          error($sformatf(
                "%s readback: hit %0b data %h, model hit %0b data %h",
                r.what,
                readback.resp_hit,
                readback.resp_data,
                r.hit,
                r.data
                ));
        end
      end
    end else if (reads.size() > 0 && reads[0].due < cycle) begin
      error("readback response missing");
      void'(reads.pop_front());
    end
  endtask

  function automatic int selected_combo();
    return int'({pipe[L+1].accept, pipe[L].accept});
  endfunction

  // One clock edge of the testbench
  task automatic step();
    slot_t s;
    check_outputs();

    // Decide the slot at stage 9 from its verdicts and the two accepts before it
    s = pipe[9];
    s.combo = int'({pipe[L+1].accept, pipe[L].accept});
    s.selected = s.ord_reason != REASON_NONE ? s.ord_reason : verdict.reason[s.combo];
    if (s.selected == REASON_NONE) s.selected = s.other_reason;
    if (s.ord_valid && s.selected == REASON_NONE && s.risk_check && !model.exists(
            s.ord_account, s.ord_instrument
        ) && model.free_list.size() <= 1) begin
      s.selected = REASON_CAPACITY_POSITIONS;
    end
    s.accept = s.ord_valid && s.selected == REASON_NONE;
    if (s.ord_valid) begin
      combo_seen[s.combo]++;
      if (s.accept) accepted++;
      else rejected++;
      if (s.exe_valid && s.ord_account == s.exe_account) same_slot++;
    end

    // Expected verdicts of the slot entering stage 8, from the state after three slots ahead
    pipe[7] = choose_release(pipe[7], pipe[8], s);
    pipe[7] = expect_verdicts(pipe[7], pipe[8], s);

    // Ledger stage of the slot entering L
    pipe[9] = commit(s);

    // Positions verdict for the slot entering stage 9
    s = pipe[8];
    s.full = s.exe_valid && s.exe_reason == REASON_NONE && is_fill(s.exe_type) &&
        !model.exists(s.exe_account, s.exe_instrument) && model.free_list.size() == 0;
    pipe[8] = s;

    // Advance
    for (int k = DEPTH - 1; k > 0; k--) pipe[k] = pipe[k-1];
    pipe[0] = next_slot();
    s = pipe[0];
    if (!s.fixed_lookup) s.snapshot_lookup = chance(50);
    if (s.rb_valid)
      locate(int'(s.rb_index), int'(s.rb_key), s.ord_hit_snapshot, s.ord_index_snapshot);
    else locate(s.ord_account, s.ord_instrument, s.ord_hit_snapshot, s.ord_index_snapshot);
    locate(s.exe_account, s.exe_instrument, s.exe_hit_snapshot, s.exe_index_snapshot);
    if (idle_noise && !s.ord_valid && !s.rb_valid) begin
      s.ord_hit_snapshot = 0;
      s.snapshot_lookup  = 1;
    end
    if (idle_noise && !s.exe_valid) begin
      s.exe_hit_snapshot = 0;
      s.snapshot_lookup  = 1;
    end
    pipe[0] = s;
    drive();
    cycle++;
  endtask

  // Reset the unit and the model, then wait for the sweep
  task automatic reset_unit(int hold);
    int busy_cycles;
    stepping = 0;
    rst <= 1'b1;
    for (int k = 0; k < DEPTH; k++) pipe[k] = slots::empty();
    reads.delete();
    model = new(NUM_ACCOUNTS);
    for (int i = 0; i < NUM_HANDLES; i++) model.free_list.push_back(i);
    model.free_list.shuffle();
    repeat (hold) @(posedge clk);
    rst <= 1'b0;
    busy_cycles = 0;
    @(posedge clk);
    if (init_busy !== 1'b1) error("init_busy low in the first cycle after reset");
    while (init_busy === 1'b1) begin
      busy_cycles++;
      @(posedge clk);
      if (busy_cycles > NUM_HANDLES + NUM_ACCOUNTS + 16) begin
        error("sweep does not end");
        break;
      end
    end
    if (busy_cycles != ((NUM_HANDLES > NUM_ACCOUNTS) ? NUM_HANDLES : NUM_ACCOUNTS)) begin
      error($sformatf("sweep took %0d cycles", busy_cycles));
    end
    $display("sweep of %0d cycles done at cycle %0d", busy_cycles, cycle);
    stepping = 1;
  endtask

  // Every clock edge steps the pipeline once the sweep has ended

  always @(posedge clk) begin
    if (trace_id >= 0) begin
      for (int k = 5; k <= L; k++) begin
        if (pipe[k].id == trace_id) begin
          $display("TRACE cycle %0d stage %0d: free_q %b free_l %b sel %b touch %b wv %b locate %p",
                   cycle, k, dut.u_exec_math.free_q, dut.u_exec_math.free_l, dut.select,
                   dut.exec_touch, lookup.exe_ai_write_valid, dut.locate_ahead[1]);
          $display("  check: exists %b ov %b po %h pe %h", dut.view_check[1].exists,
                   dut.view_check[1].order_valid, dut.view_check[1].position_order,
                   dut.view_check[1].position_exec);
          $display("  base_order0 %h base_pos %h own %h", dut.u_exec_math.base_order[0],
                   dut.u_exec_math.base_position, dut.own_delta);
          $display("  merged: exists %b ov %b po %h pe %h rows %h %h", dut.view_merged[1].exists,
                   dut.view_merged[1].order_valid, dut.view_merged[1].position_order,
                   dut.view_merged[1].position_exec, dut.position_order_row[1],
                   dut.position_exec_row[1]);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!stepping) begin
      drive();
    end else begin
      step();
      if (cycle % 5000 == 0) begin
        $display(
            "cycle %0d: %0d verdicts, %0d accepted, %0d rejected, %0d frees, %0d reads, %0d errors",
            cycle, verdicts_checked, accepted, rejected, frees, reads_checked, errors);
      end
      if (cycle > max_cycles) begin
        error("watchdog: cycle limit reached");
        $finish;
      end
    end
  end

  // Run the pipeline for a number of cycles
  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Let every slot in flight reach its end
  task automatic drain();
    bit saved;
    saved = traffic_on;
    traffic_on = 0;
    run(DEPTH + READBACK_DELAY + 2);
    traffic_on = saved;
  endtask

  // Read every ledger row the traffic can touch
  task automatic read_all();
    slot_t s;
    for (int a = 0; a <= account_space; a++) begin
      s = slots::empty();
      s.rb_valid = 1;
      s.rb_table = READ_ACCOUNT_LEDGER;
      s.rb_index = (a == account_space) ? NUM_ACCOUNTS : a;
      script.push_back(s);
      for (int i = 0; i < pair_space; i++) begin
        s.rb_table = READ_POSITION_LEDGER;
        s.rb_index = a;
        s.rb_key   = INSTRUMENT_BASE + i;
        script.push_back(s);
      end
    end
    while (script.size() > 0) run(1);
    drain();
  endtask

  // Random limits for the accounts in use
  task automatic random_limits(logic [NOTIONAL_W-1:0] scale);
    for (int a = 0; a < NUM_ACCOUNTS; a++) begin
      limits_t lim;
      lim.enabled = chance(95);
      lim.open_buy = random_notional(scale);
      lim.open_sell = random_notional(scale);
      lim.net_long = random_notional(scale);
      lim.net_short = random_notional(scale);
      lim.gross = random_notional(scale);
      limits_table[a] = lim;
    end
    for (int i = 0; i < pair_space; i++) begin
      max_long_table[INSTRUMENT_BASE+i] = wide_values ? {$urandom(), $urandom()} : 64'(pick(2000));
      max_short_table[INSTRUMENT_BASE+i] = wide_values ? {$urandom(), $urandom()} : 64'(pick(2000));
    end
  endtask

  `include "tb_szp_exposure_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "exposure_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("trace=%d", trace_id));
    void'($urandom(seed));
    $display("test %s seed %0d, %0d sessions, %0d accounts, %0d handles", test_name, seed,
             NUM_SESSIONS, NUM_ACCOUNTS, NUM_HANDLES);
    model = new(NUM_ACCOUNTS);
    for (int k = 0; k < DEPTH; k++) pipe[k] = slots::empty();
    run_test();
    drain();
    if (reads.size() != 0) error("readback responses outstanding");
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("ERROR %0d mismatches in %s", errors, test_name);
    end
    $finish;
  end

endmodule
