// Exposure unit test scenarios

task automatic add(slot_t s, int gap = 0);
  s.cycle = gap;
  script.push_back(s);
endtask

// Run the script and let it settle
task automatic play();
  while (script.size() > 0) run(1);
  drain();
endtask

task automatic expect_outcome(string tag, bit accept, reason_t reason);
  if (!decided.exists(tag)) begin
    error($sformatf("%s was never decided", tag));
  end else if (decided[tag].accept != accept || decided[tag].selected != reason) begin
    error($sformatf(
          "%s: accept %0b reason %0d, expected accept %0b reason %0d",
          tag,
          decided[tag].accept,
          decided[tag].selected,
          accept,
          reason
          ));
  end else begin
    $display("%s: accept %0b reason %0d as expected", tag, accept, reason);
  end
endtask

function automatic limits_t open_limits();
  limits_t lim;
  lim.enabled = 1;
  lim.open_buy = '1;
  lim.open_sell = '1;
  lim.net_long = {1'b0, {95{1'b1}}};
  lim.net_short = {1'b0, {95{1'b1}}};
  lim.gross = '1;
  return lim;
endfunction

// An execution report and an order of one account in one slot, for each account limit
task automatic test_same_slot();
  localparam int I = INSTRUMENT_BASE;
  limits_t lim;
  slot_t   s;
  for (int a = 1; a <= 7; a++) limits_table[a] = open_limits();
  max_long_table[I] = '1;
  max_short_table[I] = '1;
  max_long_table[I+1] = '1;
  max_short_table[I+1] = '1;

  // Open buy: the cancel in the slot frees room for the order
  lim = open_limits();
  lim.open_buy = 1000;
  limits_table[1] = lim;
  add(slots::order_slot("open_buy_setup", 1, I, 0, 900, 9));
  s = slots::order_slot("open_buy_same_slot", 1, I, 0, 500, 5);
  slots::add_cancel(s, 1, I, 0, 900, 9);
  add(s, 12);
  add(slots::order_slot("open_buy_over", 1, I, 0, 600, 6), 12);

  // Open sell
  lim = open_limits();
  lim.open_sell = 1000;
  limits_table[2] = lim;
  add(slots::order_slot("open_sell_setup", 2, I, 1, 900, 9));
  s = slots::order_slot("open_sell_same_slot", 2, I, 1, 500, 5);
  slots::add_cancel(s, 2, I, 1, 900, 9);
  add(s, 12);
  add(slots::order_slot("open_sell_over", 2, I, 1, 600, 6), 12);

  // Net long: a sell fill in the slot lowers the net
  lim = open_limits();
  lim.net_long = 1000;
  limits_table[3] = lim;
  add(slots::fill_slot(3, I, 0, 8, 100));
  s = slots::order_slot("net_long_same_slot", 3, I, 0, 500, 5);
  slots::add_fill(s, 3, I, 1, 6, 100);
  add(s, 12);
  s = slots::order_slot("net_long_fill_against", 3, I, 0, 400, 4);
  slots::add_fill(s, 3, I, 0, 5, 100);
  add(s, 12);

  // Net short: a buy fill in the slot raises the net
  lim = open_limits();
  lim.net_short = 1000;
  limits_table[4] = lim;
  add(slots::fill_slot(4, I, 1, 8, 100));
  s = slots::order_slot("net_short_same_slot", 4, I, 1, 500, 5);
  slots::add_fill(s, 4, I, 0, 6, 100);
  add(s, 12);

  // Gross: a fill in the slot flattens an entry and its net leaves the gross
  lim = open_limits();
  lim.gross = 1200;
  limits_table[5] = lim;
  add(slots::fill_slot(5, I, 0, 10, 100));
  s = slots::order_slot("gross_same_slot", 5, I + 1, 0, 500, 5);
  slots::add_fill(s, 5, I, 1, 10, 100);
  add(s, 12);
  s = slots::order_slot("gross_fill_against", 5, I + 1, 0, 500, 5);
  slots::add_fill(s, 5, I, 0, 3, 100);
  add(s, 12);

  // Position long and short: a fill on the same pair in the slot
  max_long_table[I+2]  = 10;
  max_short_table[I+2] = 10;
  add(slots::fill_slot(6, I + 2, 0, 8, 7));
  s = slots::order_slot("position_long_same_slot", 6, I + 2, 0, 60, 6);
  slots::add_fill(s, 6, I + 2, 1, 5, 7);
  add(s, 12);
  add(slots::fill_slot(7, I + 2, 1, 8, 7));
  s = slots::order_slot("position_short_same_slot", 7, I + 2, 1, 60, 6);
  slots::add_fill(s, 7, I + 2, 0, 5, 7);
  add(s, 12);
  play();

  expect_outcome("open_buy_setup", 1, REASON_NONE);
  expect_outcome("open_buy_same_slot", 1, REASON_NONE);
  expect_outcome("open_buy_over", 0, REASON_OPEN_BUY_LIMIT);
  expect_outcome("open_sell_same_slot", 1, REASON_NONE);
  expect_outcome("open_sell_over", 0, REASON_OPEN_SELL_LIMIT);
  expect_outcome("net_long_same_slot", 1, REASON_NONE);
  expect_outcome("net_long_fill_against", 0, REASON_NET_LONG_LIMIT);
  expect_outcome("net_short_same_slot", 1, REASON_NONE);
  expect_outcome("gross_same_slot", 1, REASON_NONE);
  expect_outcome("gross_fill_against", 0, REASON_GROSS_LIMIT);
  expect_outcome("position_long_same_slot", 1, REASON_NONE);
  expect_outcome("position_short_same_slot", 1, REASON_NONE);
  account_space = 8;
  pair_space = 3;
  read_all();
endtask

// The same checks with the orders one slot behind the report, then two
task automatic test_behind();
  localparam int I = INSTRUMENT_BASE;
  limits_t lim;
  slot_t   s;
  for (int gap = 0; gap < 3; gap++) begin
    int a;
    a = 8 + gap;
    lim = open_limits();
    lim.gross = 1200;
    lim.open_buy = 1000;
    limits_table[a] = lim;
    max_long_table[I] = '1;
    max_short_table[I] = '1;
    add(slots::fill_slot(a, I, 0, 10, 100));
    add(slots::order_slot("", a, I + 1, 0, 900, 9), 12);
    add(slots::fill_slot(a, I, 1, 10, 100), 12);
    add(slots::order_slot($sformatf("gross_behind_%0d", gap), a, I + 1, 0, 50, 1), gap);
    s = slots::empty();
    slots::add_cancel(s, a, I + 1, 0, 900, 9);
    add(s, 12);
    add(slots::order_slot($sformatf("open_behind_%0d", gap), a, I + 1, 0, 950, 2), gap);
  end
  play();
  for (int gap = 0; gap < 3; gap++) begin
    expect_outcome($sformatf("gross_behind_%0d", gap), 1, REASON_NONE);
    expect_outcome($sformatf("open_behind_%0d", gap), 1, REASON_NONE);
  end
endtask

// A limit lowered below the exposure: risk-reducing orders pass, others are rejected
task automatic test_lowered();
  localparam int I = INSTRUMENT_BASE;
  limits_t lim;
  slot_t   s;
  limits_table[1] = open_limits();
  max_long_table[I] = '1;
  max_short_table[I] = '1;
  add(slots::fill_slot(1, I, 0, 100, 10));
  add(slots::order_slot("lowered_setup", 1, I, 0, 300, 30), 12);
  play();

  lim.enabled = 1;
  lim.open_buy = 0;
  lim.open_sell = 0;
  lim.gross = 0;
  lim.net_long = 1000000;
  lim.net_short = 5000;
  limits_table[1] = lim;
  max_long_table[I] = 0;
  max_short_table[I] = 0;
  add(slots::order_slot("lowered_sell_reducing", 1, I, 1, 500, 50));
  add(slots::order_slot("lowered_sell_beyond", 1, I, 1, 600, 60), 12);
  add(slots::order_slot("lowered_buy", 1, I, 0, 10, 1), 12);
  s = slots::order_slot("lowered_cancel", 1, I, 0, 0, 0);
  s.risk_check = 0;
  add(s, 12);
  add(slots::order_slot("lowered_replace_flat", 1, I, 0, 0, 0), 12);
  add(slots::order_slot("lowered_sell_reducing_back_to_back", 1, I, 1, 100, 10));
  add(slots::order_slot("lowered_sell_reducing_next", 1, I, 1, 100, 10));
  play();

  expect_outcome("lowered_setup", 1, REASON_NONE);
  expect_outcome("lowered_sell_reducing", 1, REASON_NONE);
  expect_outcome("lowered_sell_beyond", 0, REASON_OPEN_SELL_LIMIT);
  expect_outcome("lowered_buy", 0, REASON_OPEN_BUY_LIMIT);
  expect_outcome("lowered_cancel", 1, REASON_NONE);
  expect_outcome("lowered_replace_flat", 1, REASON_NONE);
  expect_outcome("lowered_sell_reducing_back_to_back", 1, REASON_NONE);
  expect_outcome("lowered_sell_reducing_next", 1, REASON_NONE);
  account_space = 2;
  pair_space = 1;
  read_all();
endtask

// Reducing one instrument's position still breaches the account net limit
task automatic test_net_reduce();
  localparam int I = INSTRUMENT_BASE;
  limits_t lim;
  lim = open_limits();
  lim.net_long = 1000;
  limits_table[2] = lim;
  max_long_table[I] = '1;
  max_long_table[I+1] = '1;
  add(slots::fill_slot(2, I, 0, 10, 90));
  add(slots::fill_slot(2, I + 1, 1, 5, 10));
  add(slots::order_slot("net_reduce_breach", 2, I + 1, 0, 200, 5), 12);
  add(slots::order_slot("net_reduce_fits", 2, I + 1, 0, 100, 5), 12);
  play();
  expect_outcome("net_reduce_breach", 0, REASON_NET_LONG_LIMIT);
  expect_outcome("net_reduce_fits", 1, REASON_NONE);
  account_space = 3;
  pair_space = 2;
  read_all();
endtask

// A flat entry is freed and its row handed to another pair while an order for it is in flight
task automatic test_realloc();
  localparam int I = INSTRUMENT_BASE;
  slot_t s;
  model.lifo = 1;
  limits_table[1] = open_limits();
  limits_table[2] = open_limits();
  for (int offset = 2; offset <= 11; offset++) begin
    max_long_table[I+offset] = 6;
    max_long_table[I+16+offset] = '1;
    add(slots::fill_slot(1, I + offset, 0, 5, 10), 20);
    add(slots::fill_slot(1, I + offset, 1, 5, 10), 12);
    add(slots::fill_slot(2, I + 16 + offset, 0, 3, 10));
    for (int k = 2; k < offset; k++) add(slots::empty());
    s = slots::order_slot($sformatf("realloc_%0d", offset), 1, I + offset, 0, 40, 4);
    s.fixed_lookup = 1;
    s.snapshot_lookup = 1;
    add(s);
    add(slots::fill_slot(2, I + 16 + offset, 1, 3, 10), 2);
  end
  play();
  for (int offset = 2; offset <= 11; offset++) begin
    expect_outcome($sformatf("realloc_%0d", offset), 1, REASON_NONE);
  end
  account_space = 3;
  pair_space = 32;
  read_all();
endtask

// Fills that find no free entry
task automatic test_full();
  localparam int I = INSTRUMENT_BASE;
  slot_t s;
  check_all_combos = 0;
  model.free_list = model.free_list[0:2];
  limits_table[1] = open_limits();
  max_long_table[I+3] = '1;
  add(slots::fill_slot(1, I, 0, 1, 10));
  add(slots::fill_slot(1, I + 1, 0, 2, 10));
  add(slots::fill_slot(1, I + 2, 1, 3, 10));
  s = slots::order_slot("full_same_slot", 1, I + 3, 0, 10, 1);
  slots::add_fill(s, 1, I + 3, 0, 4, 10);
  add(s, 12);
  add(slots::fill_slot(1, I + 3, 1, 2, 10));
  add(slots::order_slot("full_behind", 1, I, 0, 10, 1));
  play();
  expect_outcome("full_same_slot", 0, REASON_CAPACITY_POSITIONS);
  expect_outcome("full_behind", 1, REASON_NONE);
  account_space = 2;
  pair_space = 4;
  read_all();
endtask

// Sparse records whose idle neighbours carry stale fields and miss in the lookup
task automatic test_idle_fields();
  localparam int I = INSTRUMENT_BASE;
  limits_t lim;
  slot_t   s;
  idle_noise = 1;
  account_space = 4;
  pair_space = 2;
  for (int a = 0; a < 4; a++) limits_table[a] = open_limits();
  max_long_table[I] = '1;
  max_short_table[I] = '1;
  max_long_table[I+1] = 100;
  max_short_table[I+1] = 80;

  // Position limits after a fill
  add(slots::order_slot("idle_position_setup", 1, I + 1, 0, 60000, 60), 12);
  s = slots::fill_slot(1, I + 1, 0, 60, 1000);
  s.release_amount = 60000;
  s.release_qty = 60;
  add(s, 12);
  add(slots::order_slot("idle_position_fits", 1, I + 1, 0, 40000, 40), 12);
  add(slots::order_slot("idle_position_long", 1, I + 1, 0, 1000, 1), 12);
  add(slots::order_slot("idle_position_short_fits", 1, I + 1, 1, 140000, 140), 12);

  // Net long after a partial fill
  lim = open_limits();
  lim.net_long = 150000;
  limits_table[2] = lim;
  add(slots::order_slot("idle_net_setup", 2, I, 0, 100000, 100), 12);
  s = slots::fill_slot(2, I, 0, 50, 1000);
  s.exe_type = EXEC_PARTIAL_FILL;
  s.release_amount = 50000;
  s.release_qty = 50;
  add(s, 12);
  add(slots::order_slot("idle_net_fits", 2, I, 0, 50000, 50), 12);
  add(slots::order_slot("idle_net_long", 2, I, 0, 100, 1), 12);

  // Gross after a fill
  lim = open_limits();
  lim.gross = 100000;
  limits_table[3] = lim;
  add(slots::fill_slot(3, I, 0, 60, 1000), 12);
  add(slots::order_slot("idle_gross_fits", 3, I + 1, 1, 40000, 40), 12);
  add(slots::order_slot("idle_gross_over", 3, I + 1, 0, 100, 1), 12);
  play();

  expect_outcome("idle_position_setup", 1, REASON_NONE);
  expect_outcome("idle_position_fits", 1, REASON_NONE);
  expect_outcome("idle_position_long", 0, REASON_POSITION_LONG_LIMIT);
  expect_outcome("idle_position_short_fits", 1, REASON_NONE);
  expect_outcome("idle_net_setup", 1, REASON_NONE);
  expect_outcome("idle_net_fits", 1, REASON_NONE);
  expect_outcome("idle_net_long", 0, REASON_NET_LONG_LIMIT);
  expect_outcome("idle_gross_fits", 1, REASON_NONE);
  expect_outcome("idle_gross_over", 0, REASON_GROSS_LIMIT);
  read_all();

  // Sparse random traffic
  exec_chance = 30;
  order_chance = 30;
  random_limits(96'd40000);
  random_phase(2, 3000);
endtask

// Largest fill notional: a price of 2^63 - 1 times a quantity of 2^32 - 1, just under 2^95
function automatic slot_t top_fill(int account, int instrument, bit sell,
                                   logic [PRICE_W-1:0] price = {1'b0, {63{1'b1}}});
  slot_t s;
  s = slots::fill_slot(account, instrument, sell, 1, 1);
  s.fill_qty = '1;
  s.fill_price = price;
  return s;
endfunction

task automatic add_read(int account, int instrument = -1);
  slot_t s;
  s = slots::empty();
  s.rb_valid = 1;
  s.rb_table = (instrument < 0) ? READ_ACCOUNT_LEDGER : READ_POSITION_LEDGER;
  s.rb_index = account;
  s.rb_key = (instrument < 0) ? 0 : instrument;
  add(s);
endtask

task automatic expect_sum(string what, wide_t actual, wide_t expected);
  if (actual != expected) begin
    error($sformatf("%s is %0d, expected %0d", what, actual, expected));
  end else begin
    $display("%s at %0d as expected", what, expected);
  end
endtask

// Set an entry's position in the ledger row and in the model, with no traffic in flight.
// A position of 2^63 takes 2^31 fills, so the ends of P are reached from a preloaded row.
task automatic preload_position(int account, int instrument, wide_t position);
  szp_exposure_pkg::position_exec_row_t row;
  pair_t entry;
  longint key;
  key = pair_key(account, instrument);
  entry = model.pairs[key];
  row = dut.u_ledger.u_position_exec.g_array.mem[entry.index];
  row.value.position = szp_exposure_pkg::qty_t'(position);
  dut.u_ledger.u_position_exec.g_array.mem[entry.index] = row;
  entry.position = position;
  model.pairs[key] = entry;
  $display("entry of account %0d instrument %0d preloaded with P %0d", account, instrument,
           position);
endtask

// Sums driven to their ends by the largest fills, and the checks against them
task automatic test_saturate();
  localparam int I = INSTRUMENT_BASE;
  // 257 of the largest fills pass 2^103
  localparam int FILLS = 258;
  slot_t s;
  for (int a = 1; a <= 8; a++) limits_table[a] = open_limits();
  for (int i = 0; i < 4; i++) begin
    max_long_table[I+i]  = '1;
    max_short_table[I+i] = '1;
  end

  // Drive NET to each end over four entries, then move it back against the end
  for (int k = 0; k < FILLS; k++) add(top_fill(1, I + k % 4, 0));
  add_read(1);
  for (int k = 0; k < 3; k++) add(top_fill(1, I + k, 1));
  add(slots::order_slot("net_high_sell", 1, I, 1, 1, 1), 12);
  add(slots::order_slot("net_high_buy", 1, I, 0, 1, 1));
  for (int k = 0; k < FILLS; k++) add(top_fill(2, I + k % 4, 1));
  add_read(2);
  for (int k = 0; k < 3; k++) add(top_fill(2, I + k, 0));
  add(slots::order_slot("net_low_buy", 2, I, 0, 1, 1), 12);
  add(slots::order_slot("net_low_sell", 2, I, 1, 1, 1));
  play();
  expect_sum("NET of account 1", model.account(1).net, NET_HIGH);
  expect_sum("NET of account 2", model.account(2).net, NET_LOW);
  expect_outcome("net_high_sell", 0, REASON_NET_SHORT_LIMIT);
  expect_outcome("net_high_buy", 0, REASON_NET_LONG_LIMIT);
  expect_outcome("net_low_buy", 0, REASON_NET_LONG_LIMIT);
  expect_outcome("net_low_sell", 0, REASON_NET_SHORT_LIMIT);

  // Cross the ends of NET beside and just ahead of an order
  for (int k = 0; k < FILLS - 2; k++) add(top_fill(7, I + k % 4, 0));
  add(slots::order_slot("net_near_high_sell", 7, I, 1, 1, 1), 12);
  add(slots::order_slot("net_near_high_buy", 7, I, 0, 1, 1));
  s = slots::order_slot("net_cross_high_same_slot", 7, I, 1, 1, 1);
  s.exe_valid = 1;
  s.exe_type = EXEC_FILL;
  s.exe_account = 7;
  s.exe_instrument = I + 1;
  s.exe_sell = 0;
  s.fill_qty = '1;
  s.fill_price = {1'b0, {63{1'b1}}};
  s.fixed_release = 1;
  add(s, 12);
  add(slots::order_slot("net_cross_high_behind", 7, I, 1, 1, 1));
  add(slots::order_slot("net_cross_high_two_behind", 7, I, 1, 1, 1));
  for (int k = 0; k < FILLS - 2; k++) add(top_fill(8, I + k % 4, 1));
  add(slots::order_slot("net_near_low_buy", 8, I, 0, 1, 1), 12);
  add(top_fill(8, I + 1, 1), 12);
  add(slots::order_slot("net_cross_low_behind", 8, I, 0, 1, 1));
  play();
  expect_sum("NET of account 7", model.account(7).net, NET_HIGH);
  expect_sum("NET of account 8", model.account(8).net, NET_LOW);
  expect_outcome("net_near_high_sell", 1, REASON_NONE);
  expect_outcome("net_near_high_buy", 0, REASON_NET_LONG_LIMIT);
  expect_outcome("net_cross_high_same_slot", 0, REASON_NET_SHORT_LIMIT);
  expect_outcome("net_cross_high_behind", 0, REASON_NET_SHORT_LIMIT);
  expect_outcome("net_cross_high_two_behind", 0, REASON_NET_SHORT_LIMIT);
  expect_outcome("net_near_low_buy", 1, REASON_NONE);
  expect_outcome("net_cross_low_behind", 0, REASON_NET_LONG_LIMIT);

  // Drive one entry's net notional to its upper end, then free the entry flat
  for (int k = 0; k < FILLS; k++) add(top_fill(3, I, 0));
  add_read(3, I);
  add_read(3);
  play();
  expect_sum("net notional of account 3 instrument 0", model.pairs[pair_key(3, I)].net, NET_HIGH);
  expect_sum("G of account 3", model.account(3).gross, NET_HIGH);
  for (int k = 0; k < FILLS; k++) add(top_fill(3, I, 1, 64'd1));
  add_read(3, I);
  add_read(3);
  add(slots::fill_slot(3, I, 0, 2, 5), 12);
  play();
  if (model.exists(3, I) && model.pairs[pair_key(3, I)].net != 10) begin
    error("entry of account 3 instrument 0 did not restart from zero");
  end
  expect_sum("G of account 3 after the free", model.account(3).gross, 10);

  // Take two entries of one account to opposite ends, so that G sits at its end while NET
  // stays near zero, then free the short entry
  for (int k = 0; k < FILLS; k++) begin
    add(top_fill(4, I + 1, 0));
    add(top_fill(4, I, 1));
  end
  add_read(4);
  add(slots::order_slot("gross_end_buy", 4, I + 2, 0, 1, 1), 12);
  add(slots::order_slot("gross_end_reducing", 4, I + 1, 1, 1, 1));
  play();
  expect_sum("net notional of account 4 instrument 0", model.pairs[pair_key(4, I)].net, NET_LOW);
  expect_sum("net notional of account 4 instrument 1", model.pairs[pair_key(4, I + 1)].net,
             NET_HIGH);
  expect_sum("G of account 4", model.account(4).gross, GROSS_HIGH);
  expect_sum("NET of account 4", model.account(4).net, 0);
  expect_outcome("gross_end_buy", 0, REASON_GROSS_LIMIT);
  expect_outcome("gross_end_reducing", 1, REASON_NONE);
  for (int k = 0; k < FILLS; k++) add(top_fill(4, I, 0, 64'd1));
  add_read(4);
  play();
  if (model.exists(4, I)) error("entry of account 4 instrument 0 was not freed");
  expect_sum("G of account 4 after the free", model.account(4).gross, GROSS_HIGH);

  // P at each end, reached beside and just ahead of an order from preloaded rows
  add(slots::fill_slot(5, I, 0, 10, 1));
  add(slots::fill_slot(6, I, 1, 10, 1));
  play();
  preload_position(5, I, POSITION_HIGH - 5);
  preload_position(6, I, POSITION_LOW + 5);
  s = slots::order_slot("position_high_same_slot", 5, I, 1, 1, 1);
  slots::add_fill(s, 5, I, 0, 10, 1);
  add(s, 12);
  add(slots::order_slot("position_high_behind", 5, I, 1, 1, 1));
  add(slots::fill_slot(5, I, 1, 3, 1), 12);
  add_read(5, I);
  add(slots::order_slot("position_high_buy", 5, I, 0, 1, 1), 12);
  add(slots::order_slot("position_high_sell", 5, I, 1, 1, 1));
  s = slots::order_slot("position_low_same_slot", 6, I, 0, 1, 1);
  slots::add_fill(s, 6, I, 1, 10, 1);
  add(s, 12);
  add(slots::order_slot("position_low_behind", 6, I, 0, 1, 1));
  add(slots::fill_slot(6, I, 0, 3, 1), 12);
  add_read(6, I);
  add(slots::order_slot("position_low_buy", 6, I, 0, 1, 1), 12);
  add(slots::order_slot("position_low_sell", 6, I, 1, 1, 1));
  play();
  expect_sum("P of account 5", model.pairs[pair_key(5, I)].position, POSITION_HIGH);
  expect_sum("P of account 6", model.pairs[pair_key(6, I)].position, POSITION_LOW);
  expect_outcome("position_high_same_slot", 0, REASON_POSITION_SHORT_LIMIT);
  expect_outcome("position_high_behind", 0, REASON_POSITION_SHORT_LIMIT);
  expect_outcome("position_high_buy", 0, REASON_POSITION_LONG_LIMIT);
  expect_outcome("position_high_sell", 0, REASON_POSITION_SHORT_LIMIT);
  expect_outcome("position_low_same_slot", 0, REASON_POSITION_LONG_LIMIT);
  expect_outcome("position_low_behind", 0, REASON_POSITION_LONG_LIMIT);
  expect_outcome("position_low_buy", 0, REASON_POSITION_LONG_LIMIT);
  expect_outcome("position_low_sell", 0, REASON_POSITION_SHORT_LIMIT);

  account_space = 9;
  pair_space = 4;
  read_all();
endtask

// Random traffic with quiet spells for readback
task automatic random_phase(int rounds, int length);
  for (int round = 0; round < rounds; round++) begin
    traffic_on = 1;
    run(length);
    traffic_on = 0;
    drain();
    read_all();
  end
endtask

task automatic require_coverage();
  for (int c = 0; c < 4; c++) begin
    if (combo_seen[c] == 0) error($sformatf("accept combination %0d never selected", c));
  end
  if (frees == 0) error("no entry was freed");
  if (accepted == 0 || rejected == 0) error("no accept and reject mix");
  if (same_slot == 0) error("no report and order of one account in one slot");
  if (variant_chance > 0 && (variants_taken == 0 || variants_dropped == 0)) begin
    error("no release taken and dropped with the replace ahead");
  end
  $display(
      "coverage: combinations %0d %0d %0d %0d, %0d accepted, %0d rejected, %0d frees, %0d same slot",
      combo_seen[0], combo_seen[1], combo_seen[2], combo_seen[3], accepted, rejected, frees,
      same_slot);
  $display("coverage: release variants %0d taken, %0d dropped", variants_taken, variants_dropped);
endtask

task automatic run_test();
  reset_unit(3);
  case (test_name)
    "exposure_random": begin
      account_space = 3;
      pair_space = 3;
      random_limits(96'd40000);
      random_phase(6, 4000);
      require_coverage();
    end
    "exposure_wide": begin
      wide_values = 1;
      account_space = 2;
      pair_space = 2;
      random_limits({2'b0, {94{1'b1}}});
      random_phase(3, 3000);
      require_coverage();
    end
    "exposure_replace_race": begin
      variant_chance = 60;
      account_space = 2;
      pair_space = 2;
      random_limits(96'd40000);
      random_phase(4, 3000);
      require_coverage();
    end
    "exposure_same_slot": begin
      test_same_slot();
      test_behind();
    end
    "exposure_lowered": test_lowered();
    "exposure_net_reduce": test_net_reduce();
    "exposure_realloc": test_realloc();
    "exposure_full": test_full();
    "exposure_idle_fields": test_idle_fields();
    "exposure_saturate": test_saturate();
    "exposure_saturate_random": begin
      top_fills = 1;
      account_space = 2;
      pair_space = 3;
      random_limits({2'b0, {94{1'b1}}});
      random_phase(4, 3000);
      for (int a = 0; a < 2; a++) begin
        if (!at_end(model.account(a).net, NET_LOW, NET_HIGH)) begin
          error($sformatf("NET of account %0d never reached an end", a));
        end
      end
      if (frees == 0) error("no entry was freed");
      $display("coverage: %0d accepted, %0d rejected, %0d frees", accepted, rejected, frees);
    end
    "exposure_reset": begin
      slot_t s;
      account_space = 3;
      pair_space = 3;
      random_limits(96'd40000);
      traffic_on = 1;
      run(1500 + pick(100));
      $display("reset in mid-traffic at cycle %0d", cycle);
      traffic_on = 0;
      s = slots::order_slot("first_after_reset", 0, INSTRUMENT_BASE, 0, 10, 1);
      slots::add_fill(s, 0, INSTRUMENT_BASE, 1, 2, 5);
      add(s);
      reset_unit(3);
      random_phase(2, 2000);
      expect_outcome("first_after_reset", decided["first_after_reset"].expected[0] == REASON_NONE,
                     decided["first_after_reset"].expected[0]);
      require_coverage();
    end
    "exposure_sweep_large": begin
      account_space = 2;
      pair_space = 2;
      random_limits(96'd40000);
      random_phase(1, 500);
    end
    default: error($sformatf("unknown test %s", test_name));
  endcase
endtask
