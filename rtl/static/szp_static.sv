// Static order checks

module szp_static
  import szp_pkg::*;
#(
    parameter int unsigned NUM_INSTRUMENTS = 32768
) (
    input logic clk,
    input logic rst,

    szp_slot_if.unit slot,
    szp_lookup_if.user lookup,
    szp_limit_read_if.reader instrument_limits,
    szp_limit_read_if.reader global_limits,
    szp_rec_if.issue reference,
    input logic [TIMESTAMP_W-1:0] ptp_time,

    szp_verdict_if.checker_port verdict,
    output logic reference_written,
    output logic [31:0] reference_dropped,
    output logic init_busy
);
  localparam int unsigned INDEX_W = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned LAST_STAGE = STAGE_VERDICT - 1;

  // Stage 0
  logic check_s0;

  // Checked order in flight, stages 1 to 8
  logic [LAST_STAGE:1] check;

  logic [PRICE_W-1:0] price_s1, price_s2, price_s3, price_s4;
  logic [QTY_W-1:0] quantity_s1, quantity_s2, quantity_s3, quantity_s4, quantity_s5;
  logic [EPOCH_W-1:0] epoch_s1, epoch_s2, epoch_s3;
  logic [WORD_W:0] magnitude_low;
  logic [WORD_W-1:0] magnitude_low_s2;
  logic magnitude_carry_s2;
  logic [PRICE_W-1:0] magnitude_s3, magnitude_s4, magnitude_s5;

  // Only the reference age is used here; the other fields belong to other units
  /* verilator lint_off UNUSEDSIGNAL */
  global_limits_t global_entry;
  instrument_limits_t limits;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] max_age_s3, max_age_s4, max_age_s5;

  logic instrument_hit_s4, instrument_hit_s5;
  logic reference_valid;
  logic [TIMESTAMP_W-1:0] reference_stamp;
  logic [PRICE_W-1:0] reference_price;

  logic [WORD_W:0] age_low;
  logic [WORD_W-1:0] age_low_s5;
  logic age_borrow_s5;
  logic [WORD_W-1:0] now_high_s5, stamp_high_s5;
  logic reference_valid_s5;

  logic [WORD_W-1:0] age_high;
  logic needs_reference;
  logic stale;
  reason_e early_reason;
  reason_e early_reason_s6, early_reason_s7, early_reason_s8;
  logic missing_s6, missing_s7, missing_s8;
  logic stale_s6, stale_s7, stale_s8;
  logic collar_on_s6, collar_on_s7, collar_on_s8;

  logic off_tick;
  logic outside_collar;
  logic over_notional;
  reason_e final_reason;
  reason_e reason_s9;

  // Stage 0: only accepted-so-far NEW and REPLACE records are checked
  assign check_s0 = slot.ord_valid && slot.ord_reason == REASON_NONE
      && (slot.ord.msg_type == TYPE_NEW || slot.ord.msg_type == TYPE_REPLACE);

  assign global_limits.rd_en = check_s0;
  assign global_limits.rd_index = '0;
  assign global_limits.ahead_en = 1'b0;
  assign global_limits.ahead_index = '0;
  assign global_limits.rd_epoch = slot.ord_epoch;

  always_ff @(posedge clk) begin
    if (rst) check <= '0;
    else check <= {check[LAST_STAGE-1:1], check_s0};
  end

  always_ff @(posedge clk) begin
    price_s1 <= slot.ord.price;
    quantity_s1 <= slot.ord.quantity;
    epoch_s1 <= slot.ord_epoch;
  end

  // Stage 1: low word of |price|
  assign magnitude_low = price_s1[PRICE_W-1] ? {1'b0, ~price_s1[WORD_W-1:0]} + 33'd1
      : {1'b0, price_s1[WORD_W-1:0]};

  always_ff @(posedge clk) begin
    magnitude_low_s2 <= magnitude_low[WORD_W-1:0];
    magnitude_carry_s2 <= magnitude_low[WORD_W];
    price_s2 <= price_s1;
    quantity_s2 <= quantity_s1;
    epoch_s2 <= epoch_s1;
  end

  // Stage 2: high word of |price|, global limits arrive
  assign global_entry = global_limits_t'(global_limits.rd_data);

  always_ff @(posedge clk) begin
    magnitude_s3[WORD_W-1:0] <= magnitude_low_s2;
    magnitude_s3[PRICE_W-1:WORD_W] <= price_s2[PRICE_W-1]
        ? ~price_s2[PRICE_W-1:WORD_W] + {{(WORD_W - 1) {1'b0}}, magnitude_carry_s2}
        : price_s2[PRICE_W-1:WORD_W];
    price_s3 <= price_s2;
    quantity_s3 <= quantity_s2;
    epoch_s3 <= epoch_s2;
    max_age_s3 <= global_entry.max_reference_age;
  end

  // Stage 3: instrument index known, read its limits and reference price
  assign instrument_limits.rd_en = check[3];
  assign instrument_limits.rd_index = lookup.ord_instr_index;
  assign instrument_limits.rd_epoch = epoch_s3;
  assign instrument_limits.ahead_en = check[2];
  assign instrument_limits.ahead_index = 16'(lookup.ord_instr_index_ahead);

  szp_static_reference #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_reference (
      .clk(clk),
      .rst(rst),
      .reference(reference),
      .ptp_time(ptp_time),
      .read_en(check[3]),
      .read_index(lookup.ord_instr_index[INDEX_W-1:0]),
      .read_valid(reference_valid),
      .read_stamp(reference_stamp),
      .read_price(reference_price),
      .written(reference_written),
      .dropped(reference_dropped),
      .init_busy(init_busy)
  );

  always_ff @(posedge clk) begin
    instrument_hit_s4 <= lookup.ord_instr_hit;
    magnitude_s4 <= magnitude_s3;
    price_s4 <= price_s3;
    quantity_s4 <= quantity_s3;
    max_age_s4 <= max_age_s3;
  end

  // Stage 4: reference row arrives, low word of its age
  assign age_low = {1'b0, ptp_time[WORD_W-1:0]} - {1'b0, reference_stamp[WORD_W-1:0]};

  always_ff @(posedge clk) begin
    age_low_s5 <= age_low[WORD_W-1:0];
    age_borrow_s5 <= age_low[WORD_W];
    now_high_s5 <= ptp_time[TIMESTAMP_W-1:WORD_W];
    stamp_high_s5 <= reference_stamp[TIMESTAMP_W-1:WORD_W];
    reference_valid_s5 <= reference_valid;
    instrument_hit_s5 <= instrument_hit_s4;
    magnitude_s5 <= magnitude_s4;
    quantity_s5 <= quantity_s4;
    max_age_s5 <= max_age_s4;
  end

  // Stage 5: instrument limits arrive, settle the single-stage checks
  assign limits = instrument_limits_t'(instrument_limits.rd_data[$bits(instrument_limits_t)-1:0]);
  assign needs_reference = limits.flags[INSTRUMENT_FLAG_NEEDS_REFERENCE];
  assign age_high = now_high_s5 - stamp_high_s5 - {{(WORD_W - 1) {1'b0}}, age_borrow_s5};
  assign stale = max_age_s5 != '0 && (age_high != '0 || age_low_s5 > max_age_s5);

  always_comb begin
    if (!instrument_hit_s5) early_reason = REASON_UNKNOWN_INSTRUMENT;
    else if (limits.flags[INSTRUMENT_FLAG_RESTRICTED]) early_reason = REASON_RESTRICTED;
    else if (limits.flags[INSTRUMENT_FLAG_HALTED]) early_reason = REASON_HALTED;
    else if (quantity_s5 > limits.max_quantity) early_reason = REASON_MAX_QUANTITY;
    else early_reason = REASON_NONE;
  end

  always_ff @(posedge clk) begin
    early_reason_s6 <= early_reason;
    missing_s6 <= needs_reference && !reference_valid_s5;
    stale_s6 <= needs_reference && stale;
    collar_on_s6 <= reference_valid_s5 && limits.collar_bps != '0;
  end

  always_ff @(posedge clk) begin
    early_reason_s7 <= early_reason_s6;
    missing_s7 <= missing_s6;
    stale_s7 <= stale_s6;
    collar_on_s7 <= collar_on_s6;
    early_reason_s8 <= early_reason_s7;
    missing_s8 <= missing_s7;
    stale_s8 <= stale_s7;
    collar_on_s8 <= collar_on_s7;
  end

  // Multi-stage arithmetic
  szp_static_tick u_tick (
      .clk(clk),
      .absolute_price(magnitude_s5),
      .tick_odd(limits.tick_odd),
      .tick_shift(limits.tick_shift),
      .tick_inverse(limits.tick_inverse),
      .tick_bound(limits.tick_bound),
      .off_tick(off_tick)
  );

  szp_static_collar u_collar (
      .clk(clk),
      .price(price_s4),
      .reference_price(reference_price),
      .collar_bps(limits.collar_bps),
      .outside(outside_collar)
  );

  szp_static_notional u_notional (
      .clk(clk),
      .absolute_price(magnitude_s3),
      .quantity(quantity_s3),
      .max_notional(limits.max_notional),
      .exceeds(over_notional)
  );

  // Stage 8: lowest failing reason
  always_comb begin
    if (early_reason_s8 != REASON_NONE) final_reason = early_reason_s8;
    else if (off_tick) final_reason = REASON_TICK_SIZE;
    else if (missing_s8) final_reason = REASON_NO_REFERENCE;
    else if (stale_s8) final_reason = REASON_STALE_REFERENCE;
    else if (collar_on_s8 && outside_collar) final_reason = REASON_PRICE_COLLAR;
    else if (over_notional) final_reason = REASON_MAX_NOTIONAL;
    else final_reason = REASON_NONE;
  end

  always_ff @(posedge clk) begin
    if (rst) reason_s9 <= REASON_NONE;
    else if (check[LAST_STAGE]) reason_s9 <= final_reason;
    else reason_s9 <= REASON_NONE;
  end

  // Stage 9: the verdict does not depend on the slots ahead
  always_comb begin
    for (int c = 0; c < 4; c++) verdict.reason[c] = reason_s9;
  end
endmodule
