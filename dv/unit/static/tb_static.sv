// Static check unit testbench

// Records and entries are built whole; each check reads only its fields
/* verilator lint_off UNUSEDSIGNAL */

module tb_static #(
    parameter int unsigned NUM_INSTRUMENTS = 256,
    parameter string NAME = "static_random"
);
  import szp_pkg::*;

  localparam int unsigned SESSIONS = 4;
  localparam int unsigned HOT = (NUM_INSTRUMENTS < 12) ? NUM_INSTRUMENTS : 12;
  localparam int unsigned WRITE_WAIT = 2 * SESSIONS;

  typedef struct {
    int unsigned session;
    int T;
    int S;
    logic checked;
    order_rec_t rec;
    reason_e framing;
    logic [EPOCH_W-1:0] epoch;
    logic hit;
    logic [INSTRUMENT_INDEX_W-1:0] index;
  } order_t;

  typedef struct {
    int w_min;
    int w_max;
    logic valid;
    logic [PRICE_W-1:0] price;
    logic [TIMESTAMP_W-1:0] stamp;
  } update_t;

  typedef struct {
    logic [INSTRUMENT_INDEX_W-1:0] index;
    logic [EPOCH_W-1:0] epoch;
  } request_t;

  logic clk;
  logic rst = 1'b1;
  logic [TIMESTAMP_W-1:0] ptp_time = '0;
  logic reference_written;
  logic [31:0] reference_dropped;
  logic init_busy;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  szp_slot_if slot (.clk(clk));
  szp_lookup_if lookup (.clk(clk));
  szp_limit_read_if #(.INDEX_W(INSTRUMENT_INDEX_W)) instrument_limits (.clk(clk));
  szp_limit_read_if #(.INDEX_W(1)) global_limits (.clk(clk));
  szp_rec_if #(.WIDTH(REF_W)) reference (.clk(clk));
  szp_verdict_if verdict (.clk(clk));

  szp_static #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) dut (
      .clk(clk),
      .rst(rst),
      .slot(slot),
      .lookup(lookup),
      .instrument_limits(instrument_limits),
      .global_limits(global_limits),
      .reference(reference),
      .ptp_time(ptp_time),
      .verdict(verdict),
      .reference_written(reference_written),
      .reference_dropped(reference_dropped),
      .init_busy(init_busy)
  );

  // Test state
  string test_name;
  int cycle;
  int errors;
  int checks;
  int unsigned reason_seen[int];
  int unsigned ambiguous;
  int unsigned expected_dropped;
  int unsigned collar_without_flag;

  reason_e reason_list[$] = '{
      REASON_NONE,
      REASON_UNKNOWN_INSTRUMENT,
      REASON_RESTRICTED,
      REASON_HALTED,
      REASON_MAX_QUANTITY,
      REASON_TICK_SIZE,
      REASON_NO_REFERENCE,
      REASON_STALE_REFERENCE,
      REASON_PRICE_COLLAR,
      REASON_MAX_NOTIONAL
  };

  order_t slot_plan[int];
  int next_complete[SESSIONS];

  request_t instrument_request[int];
  request_t global_request[int];
  instrument_limits_t served_instrument[int];
  global_limits_t served_global[int];
  logic [TIMESTAMP_W-1:0] ptp_at[int];

  instrument_limits_t entry_table[logic [INSTRUMENT_INDEX_W:0]];
  global_limits_t global_table[2];

  update_t history[int][$];
  int last_min;
  int last_max;

  logic reference_pending;
  int reference_queued;
  ref_rec_t reference_next;
  reason_e reference_next_reason;
  int last_reference;
  logic force_reference;
  logic fresh_reset;
  logic unit_time_step;
  int reference_spacing;
  logic flag_never_set;

  // Random helpers
  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [63:0] absolute(input logic [63:0] value);
    return value[63] ? -value : value;
  endfunction

  function automatic logic [63:0] odd_inverse(input logic [63:0] odd);
    logic [63:0] x;
    x = odd;
    for (int i = 0; i < 6; i++) x = x * (64'd2 - odd * x);
    return x;
  endfunction

  function automatic logic [63:0] pick_tick_odd();
    case ($urandom_range(
        0, 9
    ))
      0: return 64'd1;
      1: return 64'd3;
      2: return 64'd5;
      3: return 64'd25;
      4: return 64'd125;
      5: return 64'd999;
      6: return 64'hFFFF_FFFF_FFFF_FFFF;
      7: return {32'd0, $urandom()} | 64'd1;
      8: return {24'd0, 8'($urandom()), $urandom()} | 64'd1;
      default: return random64() | 64'd1;
    endcase
  endfunction

  function automatic instrument_limits_t random_entry();
    instrument_limits_t entry;
    logic [63:0] odd;
    entry = '0;
    entry.flags[INSTRUMENT_FLAG_RESTRICTED] = $urandom_range(0, 19) == 0;
    entry.flags[INSTRUMENT_FLAG_HALTED] = $urandom_range(0, 19) == 0;
    entry.flags[INSTRUMENT_FLAG_NEEDS_REFERENCE] = !flag_never_set && $urandom_range(0, 9) < 6;
    entry.flags[3] = 1'($urandom_range(0, 1));
    case ($urandom_range(
        0, 3
    ))
      0: entry.max_quantity = $urandom_range(1, 1000);
      1: entry.max_quantity = 32'hFFFF_FFFF;
      default: entry.max_quantity = $urandom();
    endcase
    if ($urandom_range(0, 9) < 3) begin
      entry.tick_odd = '0;
      entry.tick_shift = 6'($urandom());
      entry.tick_inverse = random64();
      entry.tick_bound = random64();
    end else begin
      odd = pick_tick_odd();
      entry.tick_odd = odd;
      case ($urandom_range(
          0, 4
      ))
        0: entry.tick_shift = 6'd0;
        1: entry.tick_shift = 6'd1;
        2: entry.tick_shift = 6'd4;
        3: entry.tick_shift = 6'd63;
        default: entry.tick_shift = 6'($urandom_range(0, 20));
      endcase
      entry.tick_inverse = odd_inverse(odd);
      entry.tick_bound   = 64'hFFFF_FFFF_FFFF_FFFF / odd;
    end
    case ($urandom_range(
        0, 4
    ))
      0: entry.collar_bps = '0;
      1: entry.collar_bps = 16'hFFFF;
      default: entry.collar_bps = 16'($urandom_range(1, 3000));
    endcase
    case ($urandom_range(
        0, 3
    ))
      0: entry.max_notional = {$urandom(), $urandom(), $urandom()};
      1: entry.max_notional = {32'd0, random64()};
      2: entry.max_notional = {64'd0, $urandom()};
      default: entry.max_notional = {$urandom_range(0, 3), random64()};
    endcase
    entry.max_long  = random64();
    entry.max_short = random64();
    return entry;
  endfunction

  function automatic instrument_limits_t entry_for(input logic [INSTRUMENT_INDEX_W-1:0] index,
                                                   input logic [EPOCH_W-1:0] epoch);
    logic [INSTRUMENT_INDEX_W:0] key;
    key = {epoch[0], index};
    if (!entry_table.exists(key)) entry_table[key] = random_entry();
    return entry_table[key];
  endfunction

  // Reference state after the first `count` updates of an instrument
  function automatic update_t state_after(input int index, input int count);
    update_t none;
    none = '{w_min: 0, w_max: 0, valid: 1'b0, price: '0, stamp: '0};
    if (count == 0) return none;
    return history[index][count-1];
  endfunction

  function automatic update_t latest_state(input int index);
    if (!history.exists(index)) return state_after(index, 0);
    return state_after(index, history[index].size());
  endfunction

  // Independent model of every static check
  function automatic reason_e model_reason(
      input order_t order, input instrument_limits_t entry, input global_limits_t global_entry,
      input update_t ref_state, input logic [TIMESTAMP_W-1:0] now);
    logic [63:0] price_abs;
    logic [63:0] shifted;
    logic [127:0] low_mask;
    logic [63:0] tick_product;
    logic needs;
    logic signed [129:0] distance;
    logic [129:0] left, right;
    logic [127:0] notional;
    logic [ 63:0] age;

    if (!order.checked) return REASON_NONE;
    if (!order.hit) return REASON_UNKNOWN_INSTRUMENT;
    if (entry.flags[INSTRUMENT_FLAG_RESTRICTED]) return REASON_RESTRICTED;
    if (entry.flags[INSTRUMENT_FLAG_HALTED]) return REASON_HALTED;
    if (order.rec.quantity > entry.max_quantity) return REASON_MAX_QUANTITY;

    price_abs = absolute(order.rec.price);
    if (entry.tick_odd != 0) begin
      low_mask = (128'd1 << entry.tick_shift) - 128'd1;
      shifted = price_abs >> entry.tick_shift;
      tick_product = shifted * entry.tick_inverse;
      if (({64'd0, price_abs} & low_mask) != 0 || tick_product > entry.tick_bound)
        return REASON_TICK_SIZE;
    end

    needs = entry.flags[INSTRUMENT_FLAG_NEEDS_REFERENCE];
    if (needs && !ref_state.valid) return REASON_NO_REFERENCE;
    age = now - ref_state.stamp;
    if (needs && global_entry.max_reference_age != 0 && age > {32'd0, global_entry.max_reference_age})
      return REASON_STALE_REFERENCE;
    if (ref_state.valid && entry.collar_bps != 0) begin
      distance = $signed({{66{order.rec.price[63]}}, order.rec.price}) -
          $signed({{66{ref_state.price[63]}}, ref_state.price});
      if (distance < 0) distance = -distance;
      left  = 130'(distance) * 130'd10000;
      right = 130'(entry.collar_bps) * 130'(absolute(ref_state.price));
      if (left > right) return REASON_PRICE_COLLAR;
    end

    notional = 128'(price_abs) * 128'(order.rec.quantity);
    if (notional > 128'(entry.max_notional)) return REASON_MAX_NOTIONAL;
    return REASON_NONE;
  endfunction

  // Cross-check the testbench tick constants against plain division
  function automatic void check_tick_constants(input instrument_limits_t entry,
                                               input logic [63:0] price);
    logic [127:0] tick;
    logic by_formula, by_division;
    logic [63:0] price_abs;
    if (entry.tick_odd == 0) return;
    price_abs = absolute(price);
    tick = 128'(entry.tick_odd) << entry.tick_shift;
    by_division = (128'(price_abs) % tick) == 0;
    by_formula = ((128'(price_abs) & ((128'd1 << entry.tick_shift) - 1)) == 0)
        && (64'((price_abs >> entry.tick_shift) * entry.tick_inverse) <= entry.tick_bound);
    if (by_division != by_formula) begin
      $display("ERROR testbench tick constants disagree odd=%0h shift=%0d price=%0h",
               entry.tick_odd, entry.tick_shift, price);
      errors++;
    end
  endfunction

  // Order generation aimed at the edges of each check
  function automatic order_t make_order(input int unsigned session, input int T);
    order_t order;
    instrument_limits_t entry;
    update_t ref_state;
    logic [63:0] tick;
    logic [63:0] size;
    logic [129:0] allowed;
    logic [63:0] offset;
    logic [127:0] limit_quantity;
    int choice;

    order.session = session;
    order.T = T;
    order.S = T + 1;
    while (order.S % SESSIONS != session) order.S++;
    order.rec = order_rec_t'({
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    });
    choice = $urandom_range(0, 19);
    if (choice < 15) order.rec.msg_type = TYPE_NEW;
    else if (choice < 18) order.rec.msg_type = TYPE_REPLACE;
    else if (choice < 19) order.rec.msg_type = TYPE_CANCEL;
    else order.rec.msg_type = 8'($urandom());
    order.framing = ($urandom_range(0, 19) == 0) ? reason_e'($urandom_range(1, 6)) : REASON_NONE;
    order.checked = order.framing == REASON_NONE
        && (order.rec.msg_type == TYPE_NEW || order.rec.msg_type == TYPE_REPLACE);
    case ($urandom_range(
        0, 4
    ))
      0: order.epoch = 64'd0;
      1: order.epoch = 64'hFFFF_FFFF;
      2: order.epoch = 64'h1_0000_0000;
      default: order.epoch = random64();
    endcase
    order.hit   = $urandom_range(0, 19) != 0;
    order.index = INSTRUMENT_INDEX_W'($urandom_range(0, HOT - 1));
    if ($urandom_range(0, 9) == 0)
      order.index = INSTRUMENT_INDEX_W'($urandom_range(0, NUM_INSTRUMENTS - 1));

    if ($urandom_range(0, 49) == 0) entry_table[{order.epoch[0], order.index}] = random_entry();
    entry = entry_for(order.index, order.epoch);
    ref_state = latest_state(int'(order.index));

    // Price
    case ($urandom_range(
        0, 11
    ))
      0: order.rec.price = 64'd0;
      1: order.rec.price = 64'd1;
      2: order.rec.price = -64'd1;
      3: order.rec.price = 64'h7FFF_FFFF_FFFF_FFFF;
      4: order.rec.price = 64'h8000_0000_0000_0000;
      5, 6: begin
        tick = entry.tick_odd << entry.tick_shift;
        case ($urandom_range(
            0, 2
        ))
          0: order.rec.price = tick * 64'($urandom_range(0, 3));
          1: order.rec.price = tick * 64'($urandom_range(0, 100));
          default: order.rec.price = tick * 64'($urandom_range(0, 100000));
        endcase
        if ($urandom_range(0, 2) == 0) order.rec.price += 64'd1;
        if ($urandom_range(0, 1) == 0) order.rec.price = -order.rec.price;
      end
      7, 8: begin
        size = absolute(ref_state.price);
        allowed = (130'(entry.collar_bps) * 130'(size)) / 130'd10000;
        offset = 64'(allowed) + 64'($urandom_range(0, 1));
        order.rec.price = ($urandom_range(0, 1) == 1) ? ref_state.price + offset :
            ref_state.price - offset;
      end
      9: order.rec.price = ref_state.price;
      10: order.rec.price = 64'($signed($urandom()));
      default: order.rec.price = random64();
    endcase

    // Quantity
    case ($urandom_range(
        0, 7
    ))
      0: order.rec.quantity = 32'd1;
      1: order.rec.quantity = 32'hFFFF_FFFF;
      2: order.rec.quantity = entry.max_quantity;
      3: order.rec.quantity = entry.max_quantity + 32'd1;
      4, 5: begin
        size = absolute(order.rec.price);
        if (size != 0) begin
          limit_quantity = 128'(entry.max_notional) / 128'(size);
          limit_quantity = limit_quantity + 128'($urandom_range(0, 1));
          order.rec.quantity = (limit_quantity > 128'hFFFF_FFFF) ? 32'hFFFF_FFFF
              : 32'(limit_quantity);
        end else begin
          order.rec.quantity = $urandom();
        end
      end
      default: order.rec.quantity = $urandom_range(1, 100000);
    endcase
    check_tick_constants(entry, order.rec.price);
    return order;
  endfunction

  // Reference generation
  task automatic plan_reference();
    logic [63:0] price;
    reference_next = ref_rec_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    reference_next.msg_type = TYPE_REFERENCE;
    reference_next.flags[REF_FLAG_CLEAR] = $urandom_range(0, 9) == 0;
    case ($urandom_range(
        0, 19
    ))
      0: reference_next.instrument_index = 32'(NUM_INSTRUMENTS) + $urandom_range(0, 3);
      1: reference_next.instrument_index = $urandom();
      2: reference_next.instrument_index = $urandom_range(0, NUM_INSTRUMENTS - 1);
      default: reference_next.instrument_index = $urandom_range(0, HOT - 1);
    endcase
    case ($urandom_range(
        0, 7
    ))
      0: price = 64'd0;
      1: price = 64'h8000_0000_0000_0000;
      2: price = 64'h7FFF_FFFF_FFFF_FFFF;
      3: price = -64'($urandom_range(1, 1000000));
      4: price = random64();
      default: price = 64'($urandom_range(1, 1000000)) * 64'd10000;
    endcase
    reference_next.price  = price;
    reference_next_reason = ($urandom_range(0, 19) == 0) ? REASON_MALFORMED_LENGTH : REASON_NONE;
  endtask

  // Record a reference update the way the table must apply it
  task automatic accept_reference(input int R);
    update_t update;
    int index;
    if (reference_next_reason != REASON_NONE
        || reference_next.instrument_index >= 32'(NUM_INSTRUMENTS)) begin
      expected_dropped++;
      return;
    end
    index = int'(reference_next.instrument_index);
    update.w_min = (R + 1 > last_min + 1) ? R + 1 : last_min + 1;
    update.w_max = ((R + 1 > last_max + 1) ? R + 1 : last_max + 1) + WRITE_WAIT;
    last_min = update.w_min;
    last_max = update.w_max;
    update.valid = !reference_next.flags[REF_FLAG_CLEAR];
    update.price = reference_next.price;
    update.stamp = ptp_time;
    history[index].push_back(update);
  endtask

  // Forget everything a reset discards
  task automatic clear_model();
    slot_plan.delete();
    instrument_request.delete();
    global_request.delete();
    served_instrument.delete();
    served_global.delete();
    ptp_at.delete();
    history.delete();
    last_min = -1000;
    last_max = -1000;
    reference_pending = 1'b0;
    reference_queued = 0;
    force_reference = 1'b0;
    expected_dropped = 0;
  endtask

  // Drive idle or random values on every input of a cycle
  task automatic drive_idle();
    slot.slot_valid = 1'($urandom_range(0, 1));
    slot.session = SESSION_W'($urandom());
    slot.ord_valid = 1'b0;
    slot.ord = order_rec_t'({
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    });
    slot.ord_reason = REASON_NONE;
    slot.ord_launch = '0;
    slot.ord_epoch = random64();
    slot.exe_valid = 1'b0;
    slot.exe = '0;
    slot.exe_reason = REASON_NONE;
    slot.exe_launch = '0;
    slot.rb_valid = 1'b0;
    slot.rb_table = '0;
    slot.rb_index = '0;
    slot.rb_key = '0;
    lookup.ord_instr_hit = 1'($urandom_range(0, 1));
    lookup.ord_instr_index = INSTRUMENT_INDEX_W'($urandom());
    lookup.ord_coid_hit = 1'b0;
    lookup.ord_coid_handle = '0;
    lookup.ord_coid_generation = '0;
    lookup.ord_ai_hit = 1'b0;
    lookup.ord_ai_index = '0;
    lookup.exe_ai_hit = 1'b0;
    lookup.exe_ai_index = '0;
    for (int c = 0; c < 4; c++) lookup.ord_reason[c] = REASON_NONE;
    lookup.exe_position_full = 1'b0;
    lookup.ord_ai_write_valid = 1'b0;
    lookup.ord_ai_write_index = '0;
    lookup.exe_ai_write_valid = 1'b0;
    lookup.exe_ai_write_index = '0;
    instrument_limits.rd_data = {
      random64(), random64(), random64(), random64(), random64(), random64(), random64(), random64()
    };
    global_limits.rd_data = {
      random64(), random64(), random64(), random64(), random64(), random64(), random64(), random64()
    };
    reference.valid = 1'b0;
    reference.rec = {random64(), random64()};
    reference.reason = REASON_NONE;
    reference.launch = '0;
    reference.epoch = '0;
  endtask

  // Compare the verdict of the order at stage 9
  task automatic check_verdict();
    order_t  order;
    reason_e got;
    reason_e expected;
    reason_e options  [$];
    int first, last, total, index;
    update_t state;
    int S;

    got = verdict.reason[0];
    for (int c = 1; c < 4; c++) begin
      if (verdict.reason[c] != got) begin
        $display("ERROR cycle %0d: verdict combinations differ", cycle);
        errors++;
      end
    end

    S = cycle - STAGE_VERDICT;
    if (!slot_plan.exists(S) || !slot_plan[S].checked) begin
      if (got != REASON_NONE) begin
        $display("ERROR cycle %0d: reason %0d without a checked order", cycle, got);
        errors++;
      end
      return;
    end

    order = slot_plan[S];
    index = int'(order.index);
    total = history.exists(index) ? history[index].size() : 0;
    first = 0;
    last  = 0;
    for (int j = 0; j < total; j++) begin
      if (history[index][j].w_max < S + 3) first = j + 1;
      if (history[index][j].w_min < S + 3) last = j + 1;
    end
    for (int k = first; k <= last; k++) begin
      state = state_after(index, k);
      expected =
          model_reason(order, served_instrument[S+5], served_global[S+2], state, ptp_at[S+4]);
      options.push_back(expected);
    end
    if (first != last) ambiguous++;

    checks++;
    foreach (options[k]) begin
      if (options[k] == got) begin
        reason_seen[int'(got)] = reason_seen.exists(int'(got)) ? reason_seen[int'(got)] + 1 : 1;
        if (got == REASON_PRICE_COLLAR
            && !served_instrument[S+5].flags[INSTRUMENT_FLAG_NEEDS_REFERENCE])
          collar_without_flag++;
        return;
      end
    end
    $display("ERROR cycle %0d: slot %0d session %0d price %0h qty %0d got reason %0d expected %0d",
             cycle, S, order.session, order.rec.price, order.rec.quantity, got, options[0]);
    errors++;
  endtask

  // Compare the limit reads with the orders in flight
  task automatic check_reads();
    order_t order;
    logic   expect_read;

    expect_read = slot_plan.exists(cycle - 3) && slot_plan[cycle-3].checked;
    if (instrument_limits.rd_en !== expect_read) begin
      $display("ERROR cycle %0d: instrument read enable %0b expected %0b", cycle,
               instrument_limits.rd_en, expect_read);
      errors++;
    end else if (expect_read) begin
      order = slot_plan[cycle-3];
      if (instrument_limits.rd_index !== order.index || instrument_limits.rd_epoch !== order.epoch)
      begin
        $display("ERROR cycle %0d: instrument read index or epoch wrong", cycle);
        errors++;
      end
      instrument_request[cycle] = '{index: order.index, epoch: order.epoch};
    end

    expect_read = slot_plan.exists(cycle) && slot_plan[cycle].checked;
    if (global_limits.rd_en !== expect_read) begin
      $display("ERROR cycle %0d: global read enable %0b expected %0b", cycle, global_limits.rd_en,
               expect_read);
      errors++;
    end else if (expect_read) begin
      if (global_limits.rd_epoch !== slot_plan[cycle].epoch) begin
        $display("ERROR cycle %0d: global read epoch wrong", cycle);
        errors++;
      end
      global_request[cycle] = '{index: '0, epoch: slot_plan[cycle].epoch};
    end
  endtask

  // Drive one cycle of traffic
  task automatic drive_cycle(input bit traffic, input bit burst_references);
    int presented;
    order_t order;
    request_t request;
    global_limits_t global_entry;

    drive_idle();

    if (unit_time_step) ptp_time = ptp_time + 64'd1;
    else
      ptp_time = ptp_time + (($urandom_range(0, 199) == 0) ? 64'd900 : 64'($urandom_range(2, 3)));
    ptp_at[cycle] = ptp_time;

    if (slot_plan.exists(cycle)) begin
      order = slot_plan[cycle];
      slot.slot_valid = 1'b1;
      slot.session = SESSION_W'(order.session);
      slot.ord_valid = 1'b1;
      slot.ord = order.rec;
      slot.ord_reason = order.framing;
      slot.ord_epoch = order.epoch;
    end
    if (slot_plan.exists(cycle - 3)) begin
      order = slot_plan[cycle-3];
      lookup.ord_instr_hit = order.hit;
      lookup.ord_instr_index = order.index;
    end

    if (instrument_request.exists(cycle - 2)) begin
      request = instrument_request[cycle-2];
      served_instrument[cycle] = entry_for(request.index, request.epoch);
      instrument_limits.rd_data = '0;
      instrument_limits.rd_data[$bits(instrument_limits_t)-1:0] = served_instrument[cycle];
    end
    if (global_request.exists(cycle - 2)) begin
      request = global_request[cycle-2];
      global_entry = global_table[request.epoch[0]];
      global_entry.reserved = {13{$urandom()}};
      served_global[cycle] = global_entry;
      global_limits.rd_data = global_entry;
    end

    // Reference framer: valid the cycle after its last beat, held while two updates wait
    presented = 0;
    if (reference_pending) begin
      reference.valid = 1'b1;
      reference.rec = reference_next;
      reference.reason = reference_next_reason;
      presented = reference_next_reason == REASON_NONE
          && reference_next.instrument_index < 32'(NUM_INSTRUMENTS);
      accept_reference(cycle);
      reference_pending = 1'b0;
    end
    if (traffic && reference_queued + presented < 2 && cycle - last_reference >= reference_spacing
        && (force_reference || $urandom_range(
            0, burst_references ? 0 : 7
        ) == 0)) begin
      force_reference = 1'b0;
      plan_reference();
      reference_pending = 1'b1;
      last_reference = cycle;
    end
    if (reference_written && reference_queued == 0) begin
      $display("ERROR cycle %0d: table write with no update queued", cycle);
      errors++;
    end
    reference_queued = reference_queued + presented - int'(reference_written);

    // Order completions per session
    if (traffic) begin
      for (int s = 0; s < SESSIONS; s++) begin
        if (cycle == next_complete[s]) begin
          order = make_order(s, cycle);
          slot_plan[order.S] = order;
          next_complete[s] = cycle + 6 + (($urandom_range(0, 1) == 0) ? 0 : $urandom_range(0, 12));
        end
      end
    end
  endtask

  // Drop state that no check needs any more
  task automatic trim(input int oldest);
    int keys[$];
    foreach (slot_plan[k]) if (k < oldest) keys.push_back(k);
    foreach (keys[k]) slot_plan.delete(keys[k]);
    keys.delete();
    foreach (ptp_at[k]) if (k < oldest) keys.push_back(k);
    foreach (keys[k]) begin
      ptp_at.delete(keys[k]);
      if (served_instrument.exists(keys[k])) served_instrument.delete(keys[k]);
      if (served_global.exists(keys[k])) served_global.delete(keys[k]);
      if (instrument_request.exists(keys[k])) instrument_request.delete(keys[k]);
      if (global_request.exists(keys[k])) global_request.delete(keys[k]);
    end
  endtask

  // Run from reset release through the sweep, then traffic
  task automatic run_phase(input int cycles, input bit burst_references, input int reset_at);
    int busy_cycles;
    busy_cycles = 0;
    for (int n = 0; n < cycles; n += init_busy ? 0 : 1) begin
      if (fresh_reset) fresh_reset = 1'b0;
      else begin
        @(posedge clk);
        #1;
      end
      if (reset_at >= 0 && n == reset_at) begin
        $display("[%0t] reset in mid-traffic at cycle %0d", $time, cycle);
        return;
      end
      if (init_busy) begin
        busy_cycles++;
        if (cycle != busy_cycles - 1) begin
          $display("ERROR init_busy high again at cycle %0d", cycle);
          errors++;
          $finish;
        end
      end else if (busy_cycles != 0 && cycle == busy_cycles) begin
        if (busy_cycles != int'(NUM_INSTRUMENTS)) begin
          $display("ERROR sweep lasted %0d cycles, expected %0d", busy_cycles, NUM_INSTRUMENTS);
          errors++;
        end
        for (int s = 0; s < SESSIONS; s++) next_complete[s] = cycle + s % 2;
        last_reference  = cycle - 100;
        force_reference = 1'b1;
        $display("[%0t] sweep done after %0d cycles, traffic starts", $time, busy_cycles);
      end
      check_verdict();
      drive_cycle(!init_busy, burst_references);
      #1;
      check_reads();
      if (cycle % 256 == 0) trim(cycle - 64);
      if (n % 10000 == 0 && n != 0) begin
        $display("[%0t] cycle %0d: %0d checks, %0d errors", $time, cycle, checks, errors);
      end
      cycle++;
    end
  endtask

  task automatic apply_reset();
    rst = 1'b1;
    drive_idle();
    repeat (3) @(posedge clk);
    #1;
    rst = 1'b0;
    clear_model();
    cycle = 0;
    fresh_reset = 1'b1;
  endtask

  initial begin
    int unsigned seed;
    int unsigned cycles;
    if (!$value$plusargs("test=%s", test_name)) test_name = NAME;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    void'($urandom(seed));
    $display("[%0t] %s: seed %0d, %0d instruments, %0d cycles", $time, test_name, seed,
             NUM_INSTRUMENTS, cycles);

    errors = 0;
    checks = 0;
    ambiguous = 0;
    collar_without_flag = 0;
    reference_spacing = 6;
    unit_time_step = 1'b0;
    flag_never_set = 1'b0;
    for (int e = 0; e < 2; e++) begin
      global_table[e] = '0;
      global_table[e].max_reference_age = (e == 0) ? 32'd0 : 32'd400;
    end

    // Reset, sweep, traffic, reset in mid-traffic, traffic again
    apply_reset();
    run_phase(int'(cycles) / 2, 1'b0, int'(cycles) / 4);
    $display("[%0t] time advances 1 ns per cycle, short reference ages", $time);
    apply_reset();
    unit_time_step = 1'b1;
    global_table[0].max_reference_age = 32'd60;
    global_table[1].max_reference_age = 32'd25;
    run_phase(int'(cycles) / 4, 1'b0, -1);
    $display("[%0t] reference bursts with two-cycle spacing", $time);
    reference_spacing = 2;
    run_phase(int'(cycles) / 4, 1'b1, -1);

    // Clear NEEDS_REFERENCE on every entry, so only the collar reads the reference
    $display("[%0t] no instrument needs a reference price", $time);
    reference_spacing = 6;
    flag_never_set = 1'b1;
    entry_table.delete();
    run_phase(int'(cycles) / 8, 1'b0, -1);

    // Let the last orders drain
    reference_spacing = 6;
    for (int s = 0; s < SESSIONS; s++) next_complete[s] = -1;
    repeat (20) begin
      @(posedge clk);
      #1;
      check_verdict();
      drive_cycle(1'b0, 1'b0);
      #1;
      check_reads();
      cycle++;
    end

    if (reference_dropped != expected_dropped) begin
      $display("ERROR dropped references %0d, expected %0d", reference_dropped, expected_dropped);
      errors++;
    end
    $display("[%0t] %0d verdicts checked, %0d inside a reference window, %0d dropped references",
             $time, checks, ambiguous, expected_dropped);
    foreach (reason_seen[r]) $display("  reason %0d seen %0d times", r, reason_seen[r]);
    foreach (reason_list[k]) begin
      if (!reason_seen.exists(int'(reason_list[k]))) begin
        $display("ERROR reason %0d never produced", reason_list[k]);
        errors++;
      end
    end
    $display("[%0t] %0d collar rejects of instruments without NEEDS_REFERENCE", $time,
             collar_without_flag);
    if (collar_without_flag == 0) begin
      $display("ERROR no collar reject of an instrument without NEEDS_REFERENCE");
      errors++;
    end
    if (expected_dropped == 0) begin
      $display("ERROR no reference was dropped");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("ERROR %0d mismatches", errors);
    $finish;
  end


  // Watchdog
  initial begin
    int unsigned limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 400000;
    repeat (limit) @(posedge clk);
    $display("ERROR watchdog expired after %0d cycles", limit);
    $finish;
  end
endmodule
