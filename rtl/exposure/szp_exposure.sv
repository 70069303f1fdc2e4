// Exposure unit: account and positions ledgers, check and reserve

module szp_exposure
  import szp_pkg::*;
  import szp_exposure_pkg::*;
#(
    parameter int unsigned NUM_ACCOUNTS = 4096,
    parameter int unsigned NUM_HANDLES  = 65536
) (
    input logic clk,
    input logic rst,

    szp_slot_if.unit slot,
    szp_lookup_if.user lookup,
    szp_limit_read_if.reader account_limits,
    szp_limit_read_if.observer instrument_limits,
    szp_order_ctx_if.user order_ctx,
    szp_exec_delta_if.user exec_delta,
    szp_ledger_if.unit ledger,
    szp_verdict_if.checker_port verdict,
    szp_hash_update_if.exposure hash_update,
    szp_readback_if.responder readback,

    output logic init_busy
);
  localparam int unsigned ACCOUNT_INDEX_W = (NUM_ACCOUNTS > 1) ? $clog2(NUM_ACCOUNTS) : 1;
  localparam int unsigned POSITION_INDEX_W = (NUM_HANDLES > 1) ? $clog2(NUM_HANDLES) : 1;
  localparam int unsigned PRODUCT_STAGE = 4;
  localparam int unsigned READ_STAGE = 5;
  localparam int unsigned ROW_AHEAD_STAGE = 3;
  localparam int unsigned MERGE_STAGE = 6;
  localparam int unsigned DELTA_STAGE = 8;
  localparam int unsigned LIMITS_STAGE = 3;
  localparam logic [1:0] READ_ACCOUNT_LEDGER = 2'd0;
  localparam logic [1:0] READ_POSITION_LEDGER = 2'd1;
  localparam int unsigned ORDER_LANE = 0;
  localparam int unsigned EXEC_LANE = 1;

  // One slot as it moves down the pipeline
  typedef struct packed {
    logic ord_present;
    logic ord_active;
    logic rb_active;
    logic rb_position;
    logic [ACCOUNT_FIELD_W-1:0] ord_account;
    logic [INSTRUMENT_ID_W-1:0] ord_instrument;
    logic ord_account_ok;
    logic exe_active;
    logic [ACCOUNT_FIELD_W-1:0] exe_account;
    logic [INSTRUMENT_ID_W-1:0] exe_instrument;
    logic exe_account_ok;
    logic exe_fill;
    logic exe_fill_sell;
    logic [QTY_W-1:0] exe_fill_qty;
    logic [NOTIONAL_W-1:0] exe_fill_notional;
    match_t ord_match;
    match_t exe_match;
    logic same_account;
    logic same_pair;
    limits_t limits;
    logic [POSITION_W-1:0] max_long;
    logic [POSITION_W-1:0] max_short;
    slot_delta_t delta;
    logic exe_full;
  } slot_t;

  slot_t slot_in;
  slot_t stage_q[1:WINDOW];
  match_t ord_match_in;
  match_t exe_match_in;
  logic accept_one_q;
  logic accept_two_q;
  logic [1:0] select;

  // Interfaces between the parts
  capture_t [WINDOW-1:0] capture_order;
  capture_t [WINDOW-1:0] capture_exec;
  ledger_event_t ledger_event;
  locate_t [1:0] locate_ahead;
  view_t [1:0] view_merged;
  view_t [1:0] view_check;
  view_t [1:0] view_ledger;
  logic [1:0] row_read_q;
  logic [1:0] row_valid_q;
  account_order_t [1:0] account_order_row;
  account_exec_t [1:0] account_exec_row;
  position_order_row_t [1:0] position_order_row;
  position_exec_row_t [1:0] position_exec_row;
  logic [NOTIONAL_W-1:0] fill_notional;
  notional_t [1:0] net_before;
  notional_t [1:0] net_after;
  ends_t [1:0] net_after_ends;
  ends_t one_net_ends;
  ends_t ledger_net_ends;
  noperand_t [1:0] exec_net_after;
  noperand_t [1:0] exec_net_before;
  logic [3:0] exec_free;
  noperand_t [1:0] exec_net_after_operand;
  noperand_t [1:0] exec_net_before_operand;
  slot_delta_t own_delta;
  logic own_evaluate;
  logic one_full;
  logic [1:0] one_zeroed;
  logic exec_touch;
  logic exec_free_selected;
  account_exec_t account_exec_new;
  position_exec_t position_exec_new;
  account_order_t account_order_new;
  position_order_t position_order_new;
  logic ledger_full;
  logic ledger_zeroed;
  // Records and shared structs are used only in part
  // verilator lint_off UNUSEDSIGNAL
  account_limits_t account_entry;
  instrument_limits_t instrument_entry;
  // verilator lint_on UNUSEDSIGNAL

  // Match bits of one lane against the slot a given distance ahead
  function automatic capture_t ahead(input match_t match, input int unsigned distance);
    ahead.exec_account = match.exec_account[distance];
    ahead.exec_pair = match.exec_pair[distance];
    ahead.order_account = match.order_account[distance];
    ahead.order_pair = match.order_pair[distance];
  endfunction

  // Records and shared structs are used only in part
  // verilator lint_off UNUSEDSIGNAL
  // Record as it enters at the slot
  always_comb begin
    exec_rec_t  exe;
    order_rec_t ord;
    ord = slot.ord;
    exe = slot.exe;
    slot_in = '0;
    slot_in.ord_present = slot.ord_valid && !init_busy;
    slot_in.ord_active = slot_in.ord_present && slot.ord_reason == REASON_NONE;
    slot_in.rb_active = slot.rb_valid && !slot.ord_valid && !init_busy
        && (slot.rb_table == READ_ACCOUNT_LEDGER || slot.rb_table == READ_POSITION_LEDGER);
    slot_in.rb_position = slot.rb_table == READ_POSITION_LEDGER;
    if (slot_in.rb_active) begin
      slot_in.ord_account = slot.rb_index[ACCOUNT_FIELD_W-1:0];
      slot_in.ord_instrument = slot.rb_key;
      slot_in.ord_account_ok = slot.rb_index < NUM_ACCOUNTS;
    end else begin
      slot_in.ord_account = ord.account;
      slot_in.ord_instrument = ord.instrument;
      slot_in.ord_account_ok = ord.account < ACCOUNT_FIELD_W'(NUM_ACCOUNTS);
    end
    slot_in.exe_active = slot.exe_valid && slot.exe_reason == REASON_NONE && !init_busy;
    slot_in.exe_account = exe.account;
    slot_in.exe_instrument = exe.instrument;
    slot_in.exe_account_ok = exe.account < ACCOUNT_FIELD_W'(NUM_ACCOUNTS);
    slot_in.exe_fill = exe.msg_type == EXEC_PARTIAL_FILL || exe.msg_type == EXEC_FILL;
    slot_in.exe_fill_sell = exe.side == SIDE_SELL;
    slot_in.exe_fill_qty = exe.last_qty;
  end
  // verilator lint_on UNUSEDSIGNAL

  // Match both lanes against every slot ahead, once, at the slot
  always_comb begin
    logic order_lane;
    logic account_equal;
    logic instrument_equal;
    order_lane   = slot_in.ord_active || slot_in.rb_active;
    ord_match_in = '0;
    exe_match_in = '0;
    for (int j = 1; j <= WINDOW; j++) begin
      // Order lane against the slot j ahead
      account_equal = stage_q[j].exe_account == slot_in.ord_account;
      instrument_equal = stage_q[j].exe_instrument == slot_in.ord_instrument;
      ord_match_in.exec_account[j] = order_lane && stage_q[j].exe_active && account_equal;
      ord_match_in.exec_pair[j] = ord_match_in.exec_account[j] && instrument_equal;
      account_equal = stage_q[j].ord_account == slot_in.ord_account;
      instrument_equal = stage_q[j].ord_instrument == slot_in.ord_instrument;
      ord_match_in.order_account[j] = order_lane && stage_q[j].ord_active && account_equal;
      ord_match_in.order_pair[j] = ord_match_in.order_account[j] && instrument_equal;

      // Execution lane against the slot j ahead
      account_equal = stage_q[j].exe_account == slot_in.exe_account;
      instrument_equal = stage_q[j].exe_instrument == slot_in.exe_instrument;
      exe_match_in.exec_account[j] = slot_in.exe_active && stage_q[j].exe_active && account_equal;
      exe_match_in.exec_pair[j] = exe_match_in.exec_account[j] && instrument_equal;
      account_equal = stage_q[j].ord_account == slot_in.exe_account;
      instrument_equal = stage_q[j].ord_instrument == slot_in.exe_instrument;
      exe_match_in.order_account[j] = slot_in.exe_active && stage_q[j].ord_active && account_equal;
      exe_match_in.order_pair[j] = exe_match_in.order_account[j] && instrument_equal;
    end
  end

  // Advance the slots
  always_ff @(posedge clk) begin
    slot_t entering;
    entering = slot_in;
    entering.ord_match = ord_match_in;
    entering.exe_match = exe_match_in;
    entering.same_account = (slot_in.ord_active || slot_in.rb_active) && slot_in.exe_active
        && slot_in.ord_account == slot_in.exe_account;
    entering.same_pair = entering.same_account && slot_in.ord_instrument == slot_in.exe_instrument;
    stage_q[1] <= entering;
    for (int stage = 2; stage <= WINDOW; stage++) begin
      stage_q[stage] <= stage_q[stage-1];
    end

    // Account limits arrive two cycles after the read
    stage_q[LIMITS_STAGE].limits.enabled <= account_entry.flags[ACCOUNT_FLAG_ENABLED];
    stage_q[LIMITS_STAGE].limits.open_buy <= nwiden(account_entry.open_buy);
    stage_q[LIMITS_STAGE].limits.open_sell <= nwiden(account_entry.open_sell);
    stage_q[LIMITS_STAGE].limits.net_long <= nwiden(account_entry.net_long);
    stage_q[LIMITS_STAGE].limits.net_short <= nwiden(account_entry.net_short);
    stage_q[LIMITS_STAGE].limits.gross <= nwiden(account_entry.gross);

    // Fill notional and instrument limits
    stage_q[PRODUCT_STAGE+1].exe_fill_notional <= fill_notional;
    stage_q[READ_STAGE+1].max_long <= instrument_entry.max_long;
    stage_q[READ_STAGE+1].max_short <= instrument_entry.max_short;

    // Deltas and the positions verdict of the execution lane
    stage_q[DELTA_STAGE+1].delta <= own_delta;
    stage_q[STAGE_VERDICT+1].exe_full <= lookup.exe_position_full && stage_q[STAGE_VERDICT].exe_active;

    if (rst) begin
      for (int stage = 1; stage <= WINDOW; stage++) begin
        stage_q[stage].ord_present <= 1'b0;
        stage_q[stage].ord_active  <= 1'b0;
        stage_q[stage].rb_active   <= 1'b0;
        stage_q[stage].exe_active  <= 1'b0;
      end
    end
  end

  assign account_entry = account_limits.rd_data;
  assign instrument_entry = instrument_limits.rd_data[$bits(instrument_limits_t)-1:0];

  // Account limits are read at the slot
  always_comb begin
    account_limits.rd_en = slot_in.ord_present;
    account_limits.rd_index = slot_in.ord_account_ok ? slot_in.ord_account : '0;
    account_limits.rd_epoch = slot.ord_epoch;
    account_limits.ahead_en = 1'b0;
    account_limits.ahead_index = '0;
  end

  // Fill notional from the report, ready at stage 4
  szp_exposure_fill u_fill (
      .clk(clk),
      .price(slot.exe.last_price),
      .quantity(slot.exe.last_qty),
      .notional(fill_notional)
  );

  // Capture selects: the record at stage k against the slot at L
  always_comb begin
    capture_order[0] = ahead(ord_match_in, WINDOW);
    capture_exec[0]  = ahead(exe_match_in, WINDOW);
    for (int stage = 1; stage < WINDOW; stage++) begin
      capture_order[stage] = ahead(stage_q[stage].ord_match, WINDOW - stage);
      capture_exec[stage]  = ahead(stage_q[stage].exe_match, WINDOW - stage);
    end
  end

  // Forwarded views
  szp_exposure_view u_order_view (
      .clk(clk),
      .capture(capture_order),
      .ledger_event(ledger_event),
      .lookup_hit(lookup.ord_ai_hit),
      .lookup_index(lookup.ord_ai_index),
      .row_valid(row_valid_q[ORDER_LANE]),
      .account_order_row(account_order_row[ORDER_LANE]),
      .account_exec_row(account_exec_row[ORDER_LANE]),
      .position_order_row(position_order_row[ORDER_LANE]),
      .position_exec_row(position_exec_row[ORDER_LANE]),
      .locate_ahead(locate_ahead[ORDER_LANE]),
      .view_merged(view_merged[ORDER_LANE]),
      .view_check(view_check[ORDER_LANE]),
      .view_ledger(view_ledger[ORDER_LANE])
  );

  szp_exposure_view u_exec_view (
      .clk(clk),
      .capture(capture_exec),
      .ledger_event(ledger_event),
      .lookup_hit(lookup.exe_ai_hit),
      .lookup_index(lookup.exe_ai_index),
      .row_valid(row_valid_q[EXEC_LANE]),
      .account_order_row(account_order_row[EXEC_LANE]),
      .account_exec_row(account_exec_row[EXEC_LANE]),
      .position_order_row(position_order_row[EXEC_LANE]),
      .position_exec_row(position_exec_row[EXEC_LANE]),
      .locate_ahead(locate_ahead[EXEC_LANE]),
      .view_merged(view_merged[EXEC_LANE]),
      .view_check(view_check[EXEC_LANE]),
      .view_ledger(view_ledger[EXEC_LANE])
  );

  // Row reads, presented at stage 3 and made at stage 4
  logic [1:0] account_read;
  logic [1:0][ACCOUNT_INDEX_W-1:0] account_index;
  logic [1:0] position_read;
  logic [1:0][POSITION_INDEX_W-1:0] position_index;
  logic [1:0] row_ahead_q;

  // Present the reads a cycle ahead so that the ledger tiles take them from register
  // copies. A read address formed at stage 4 cannot be buffered out to every tile in time.
  always_comb begin
    account_read[ORDER_LANE] = stage_q[ROW_AHEAD_STAGE].ord_active
        || stage_q[ROW_AHEAD_STAGE].rb_active;
    account_index[ORDER_LANE] = stage_q[ROW_AHEAD_STAGE].ord_account_ok
        ? stage_q[ROW_AHEAD_STAGE].ord_account[ACCOUNT_INDEX_W-1:0] : '0;
    account_read[EXEC_LANE] = stage_q[ROW_AHEAD_STAGE].exe_active;
    account_index[EXEC_LANE] = stage_q[ROW_AHEAD_STAGE].exe_account_ok
        ? stage_q[ROW_AHEAD_STAGE].exe_account[ACCOUNT_INDEX_W-1:0] : '0;
    for (int lane = 0; lane < 2; lane++) begin
      position_read[lane]  = account_read[lane];
      position_index[lane] = locate_ahead[lane].index[POSITION_INDEX_W-1:0];
    end
  end

  // Follow the reads until their rows merge
  always_ff @(posedge clk) begin
    if (rst) begin
      row_ahead_q <= '0;
      row_read_q  <= '0;
      row_valid_q <= '0;
    end else begin
      row_ahead_q <= account_read;
      row_read_q  <= row_ahead_q;
      row_valid_q <= row_read_q;
    end
  end

  szp_exposure_ledger #(
      .NUM_ACCOUNTS(NUM_ACCOUNTS),
      .NUM_HANDLES (NUM_HANDLES)
  ) u_ledger (
      .clk(clk),
      .rst(rst),
      .init_busy(init_busy),
      .account_read(account_read),
      .account_index(account_index),
      .position_read(position_read),
      .position_index(position_index),
      .account_order_row(account_order_row),
      .account_exec_row(account_exec_row),
      .position_order_row(position_order_row),
      .position_exec_row(position_exec_row),
      .account_order_write(ledger_event.order_account),
      .account_order_index(stage_q[WINDOW].ord_account[ACCOUNT_INDEX_W-1:0]),
      .account_order_data(ledger_event.account_order),
      .account_exec_write(ledger_event.exec_account),
      .account_exec_index(stage_q[WINDOW].exe_account[ACCOUNT_INDEX_W-1:0]),
      .account_exec_data(ledger_event.account_exec),
      .position_order_write(ledger_event.order_position),
      .position_order_index(ledger_event.order_index[POSITION_INDEX_W-1:0]),
      .position_order_data(ledger_event.position_order),
      .position_exec_write(ledger_event.exec_position),
      .position_exec_index(ledger_event.exec_index[POSITION_INDEX_W-1:0]),
      .position_exec_data(ledger_event.position_exec),
      .position_exec_follow(view_ledger[EXEC_LANE].order_valid && !exec_free_selected)
  );

  // Net notional of the execution lane's entry
  always_comb begin
    for (int a = 0; a < 2; a++) begin
      one_zeroed[a] = stage_q[STAGE_VERDICT].exe_active && (exec_free[{accept_one_q, 1'(a)}] || one_full);
    end
  end

  assign one_full = lookup.exe_position_full && stage_q[STAGE_VERDICT].exe_active;

  logic [3:0] net_fill_on;
  logic [3:0] net_fill_sell;
  notional_t [3:0] net_fill;

  always_comb begin
    for (int j = 1; j <= 4; j++) begin
      net_fill_on[j-1] = stage_q[MERGE_STAGE].exe_match.exec_pair[j] && stage_q[MERGE_STAGE+j].exe_fill;
      net_fill_sell[j-1] = stage_q[MERGE_STAGE+j].exe_fill_sell;
      net_fill[j-1] = nwiden(stage_q[MERGE_STAGE+j].exe_fill_notional);
    end
  end

  szp_exposure_net u_net (
      .clk(clk),
      .base(view_merged[EXEC_LANE].position_exec.net),
      .fill_on(net_fill_on),
      .fill_sell(net_fill_sell),
      .fill(net_fill),
      .own_fill_on(stage_q[MERGE_STAGE].exe_active && stage_q[MERGE_STAGE].exe_fill),
      .own_fill_sell(stage_q[MERGE_STAGE].exe_fill_sell),
      .own_fill(nwiden(stage_q[MERGE_STAGE].exe_fill_notional)),
      .zeroed_four(stage_q[MERGE_STAGE].exe_match.exec_pair[4] && ledger_zeroed),
      .zeroed_three(stage_q[MERGE_STAGE+1].exe_match.exec_pair[3] && ledger_zeroed),
      .zeroed_two(stage_q[DELTA_STAGE].exe_match.exec_pair[2] && ledger_zeroed),
      .zeroed_one(stage_q[DELTA_STAGE].exe_match.exec_pair[1] ? one_zeroed : 2'b00),
      .one_pair(stage_q[DELTA_STAGE].exe_match.exec_pair[1]),
      .one_ends(one_net_ends),
      .two_pair(stage_q[DELTA_STAGE].exe_match.exec_pair[2]),
      .two_ends(ledger_net_ends),
      .view_ends(net_ends(view_check[EXEC_LANE].position_exec.net)),
      .net_before(net_before),
      .net_after(net_after),
      .after_ends(net_after_ends)
  );

  // Deltas of the slot at stage 8
  always_comb begin
    own_delta = '0;
    own_delta.order_on = stage_q[DELTA_STAGE].ord_active && order_ctx.risk_check;
    own_delta.order_sell = order_ctx.sell;
    own_delta.reserve = nwiden(order_ctx.reserve_delta);
    own_delta.reserve_qty = qwiden(order_ctx.qty_delta);
    own_delta.exec_on = stage_q[DELTA_STAGE].exe_active;
    own_delta.release_sell = exec_delta.sell;
    own_delta.release_notional = exec_delta.apply ? nwiden(exec_delta.release_notional) : '0;
    own_delta.release_qty = exec_delta.apply ? qwiden(exec_delta.release_qty) : '0;
    own_delta.release_alt_on = exec_delta.apply ? exec_delta.release_alt_on : '0;
    own_delta.release_notional_alt = exec_delta.apply ? nwiden(exec_delta.release_notional_alt)
        : '0;
    own_delta.release_qty_alt = exec_delta.apply ? qwiden(exec_delta.release_qty_alt) : '0;
    own_delta.fill_on = stage_q[DELTA_STAGE].exe_fill;
    own_delta.fill_sell = stage_q[DELTA_STAGE].exe_fill_sell;
    own_delta.fill = nwiden(stage_q[DELTA_STAGE].exe_fill_notional);
    own_delta.fill_qty = qwiden(POSITION_W'(stage_q[DELTA_STAGE].exe_fill_qty));
    own_evaluate = own_delta.order_on
        && (order_ctx.reserve_delta != '0 || order_ctx.qty_delta != '0);
  end

  szp_exposure_exec_math u_exec_math (
      .clk(clk),
      .view(view_check[EXEC_LANE]),
      .ledger_event(ledger_event),
      .two_ahead(ahead(stage_q[DELTA_STAGE].exe_match, 2)),
      .one_delta(stage_q[STAGE_VERDICT].delta),
      .one_ahead(ahead(stage_q[DELTA_STAGE].exe_match, 1)),
      .one_accept(accept_one_q),
      .one_full(one_full),
      .one_zeroed(one_zeroed),
      .one_net_after(exec_net_after_operand[accept_one_q]),
      .one_net_before(exec_net_before_operand[accept_one_q]),
      .own(own_delta),
      .net_before(net_before),
      .net_after(net_after),
      .net_after_ends(net_after_ends),
      .own_net_after(exec_net_after),
      .own_net_before(exec_net_before),
      .free(exec_free),
      .net_after_operand(exec_net_after_operand),
      .net_before_operand(exec_net_before_operand),
      .one_net_ends(one_net_ends),
      .select(select),
      .full(ledger_full),
      .touch(exec_touch),
      .free_selected(exec_free_selected),
      .account_exec_new(account_exec_new),
      .position_exec_new(position_exec_new),
      .position_net_ends(ledger_net_ends)
  );

  szp_exposure_order_math u_order_math (
      .clk(clk),
      .view(view_check[ORDER_LANE]),
      .ledger_event(ledger_event),
      .two_ahead(ahead(stage_q[DELTA_STAGE].ord_match, 2)),
      .one_delta(stage_q[STAGE_VERDICT].delta),
      .one_ahead(ahead(stage_q[DELTA_STAGE].ord_match, 1)),
      .one_accept(accept_one_q),
      .one_full(one_full),
      .one_zeroed(one_zeroed),
      .one_net_after(exec_net_after_operand[accept_one_q]),
      .one_net_before(exec_net_before_operand[accept_one_q]),
      .exec_delta(own_delta),
      .same_account(stage_q[DELTA_STAGE].same_account),
      .same_pair(stage_q[DELTA_STAGE].same_pair),
      .exec_net_after(exec_net_after),
      .exec_net_before(exec_net_before),
      .own(own_delta),
      .present(stage_q[DELTA_STAGE].ord_active),
      .unknown_account(!stage_q[DELTA_STAGE].ord_account_ok || !stage_q[DELTA_STAGE].limits.enabled),
      .evaluate(own_evaluate),
      .limits(stage_q[DELTA_STAGE].limits),
      .max_long(stage_q[DELTA_STAGE].max_long),
      .max_short(stage_q[DELTA_STAGE].max_short),
      .exec_full(one_full),
      .exec_free(exec_free),
      .reason(verdict.reason),
      .select(select),
      .exec_zeroed(stage_q[WINDOW].same_pair && ledger_zeroed),
      .account_order_new(account_order_new),
      .position_order_new(position_order_new)
  );

  // Ledger stage
  assign select = {accept_two_q, accept_one_q};
  assign ledger_full = stage_q[WINDOW].exe_full;
  assign ledger_zeroed = stage_q[WINDOW].exe_active && (exec_free_selected || ledger_full);

  always_comb begin
    logic accept;
    accept = ledger.ord_accept && stage_q[WINDOW].ord_active;
    ledger_event = '0;

    // Execution lane first
    ledger_event.exec_account = stage_q[WINDOW].exe_active && stage_q[WINDOW].exe_account_ok;
    ledger_event.account_exec = account_exec_new;
    ledger_event.exec_position = stage_q[WINDOW].exe_active && !ledger_full && lookup.exe_ai_write_valid
        && (exec_touch || exec_free_selected);
    ledger_event.exec_free = ledger_event.exec_position && exec_free_selected;
    ledger_event.exec_index = lookup.exe_ai_write_index;
    ledger_event.position_exec = position_exec_new;

    // Then the order
    ledger_event.order_account_pending = stage_q[WINDOW].ord_active && stage_q[WINDOW].delta.order_on && stage_q[WINDOW].ord_account_ok;
    ledger_event.order_account = ledger_event.order_account_pending && accept;
    ledger_event.account_order = account_order_new;
    ledger_event.order_position_pending = stage_q[WINDOW].ord_active && lookup.ord_ai_write_valid;
    ledger_event.order_position = ledger_event.order_position_pending && accept;
    ledger_event.order_index = lookup.ord_ai_write_index;
    ledger_event.position_order = position_order_new;
  end

  // Accepts of the two slots just decided
  always_ff @(posedge clk) begin
    if (rst) begin
      accept_one_q <= 1'b0;
      accept_two_q <= 1'b0;
    end else begin
      accept_one_q <= ledger.ord_accept && stage_q[WINDOW].ord_active;
      accept_two_q <= accept_one_q;
    end
  end

  // Free an entry left flat
  always_comb begin
    hash_update.ai_free_valid = ledger_event.exec_free;
    hash_update.ai_free_index = lookup.exe_ai_write_index;
    hash_update.ai_free_account = stage_q[WINDOW].exe_account;
    hash_update.ai_free_instrument = stage_q[WINDOW].exe_instrument;
  end

  // Readback sees the row after the report of its own slot
  szp_exposure_readback u_readback (
      .clk(clk),
      .rst(rst),
      .request(stage_q[WINDOW].rb_active),
      .position_table(stage_q[WINDOW].rb_position),
      .account_ok(stage_q[WINDOW].ord_account_ok),
      .exists((stage_q[WINDOW].same_pair && ledger_event.exec_position)
              ? !ledger_event.exec_free : view_ledger[ORDER_LANE].exists),
      .account_order(view_ledger[ORDER_LANE].account_order),
      .account_exec((stage_q[WINDOW].same_account && ledger_event.exec_account)
                    ? ledger_event.account_exec : view_ledger[ORDER_LANE].account_exec),
      .position_order((stage_q[WINDOW].same_pair && ledger_event.exec_free)
                      ? '0 : view_ledger[ORDER_LANE].position_order),
      .position_exec((stage_q[WINDOW].same_pair && ledger_event.exec_position)
                     ? ledger_event.position_exec : view_ledger[ORDER_LANE].position_exec),
      .response(readback)
  );

endmodule
