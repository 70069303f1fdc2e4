// Rate bucket types and arithmetic

package szp_rate_pkg;
  import szp_pkg::*;

  localparam int unsigned SETTING_W = 16;
  localparam int unsigned LEVEL_W = SETTING_W + RATE_FRACTION_W;
  localparam int unsigned TICK_W = 12;
  localparam int unsigned CYCLE_W = TICK_W + RATE_TICK_SHIFT;
  localparam int unsigned REFILL_W = TICK_W + SETTING_W;
  localparam logic [LEVEL_W-1:0] TOKEN = LEVEL_W'(1) << RATE_FRACTION_W;

  typedef struct packed {
    logic [SETTING_W-1:0] burst;
    logic [SETTING_W-1:0] refill;
  } setting_t;

  typedef struct packed {
    logic [LEVEL_W-1:0] level;
    setting_t setting;
  } bucket_t;

  // Both buckets of an account share the tick of their last use
  typedef struct packed {
    logic [TICK_W-1:0] tick;
    bucket_t message;
    bucket_t order;
  } row_t;

  // Level after the refill, or full when the setting changed
  function automatic logic [LEVEL_W-1:0] refill_level(
      input bucket_t bucket, input setting_t setting, input logic [REFILL_W-1:0] amount);
    logic [LEVEL_W:0] full;
    logic [LEVEL_W:0] sum;
    full = {1'b0, setting.burst, RATE_FRACTION_W'(0)};
    sum  = {1'b0, bucket.level} + (LEVEL_W + 1)'(amount);
    if (bucket.setting != setting || sum > full) begin
      return full[LEVEL_W-1:0];
    end
    return sum[LEVEL_W-1:0];
  endfunction

  typedef struct packed {
    logic pass;
    logic [LEVEL_W-1:0] level;
    logic [LEVEL_W-1:0] taken;
  } step_t;

  // Limits of one refill and check that do not depend on the level
  typedef struct packed {
    logic changed;
    logic [LEVEL_W+1:0] cap_above;
    logic [LEVEL_W+1:0] pass_from;
    logic [LEVEL_W-1:0] refill;
    logic [LEVEL_W-1:0] refill_less_token;
  } bound_t;

  function automatic bound_t bucket_bound(input setting_t remembered, input setting_t setting,
                                          input logic [REFILL_W-1:0] amount);
    logic [LEVEL_W+1:0] full;
    bound_t bound;
    full = {2'b00, setting.burst, RATE_FRACTION_W'(0)};
    bound.changed = remembered != setting;
    bound.cap_above = full - (LEVEL_W + 2)'(amount);
    bound.pass_from = (LEVEL_W + 2)'(TOKEN) - (LEVEL_W + 2)'(amount);
    bound.refill = LEVEL_W'(amount);
    bound.refill_less_token = LEVEL_W'(amount) - TOKEN;
    return bound;
  endfunction

  // Refill, check and charge against limits fixed a stage earlier
  function automatic step_t bucket_step(input logic [LEVEL_W-1:0] level,
                                        input logic [SETTING_W-1:0] burst, input bound_t bound);
    logic signed [LEVEL_W+1:0] wide;
    logic capped;
    step_t step;
    wide = {2'b00, level};
    capped = bound.changed || wide > $signed(bound.cap_above);
    step.level = capped ? {burst, RATE_FRACTION_W'(0)} : level + bound.refill;
    step.pass = burst == '0 || capped || wide >= $signed(bound.pass_from);
    if (burst == '0) begin
      step.taken = step.level;
    end else if (capped) begin
      step.taken = {burst - 1'b1, RATE_FRACTION_W'(0)};
    end else begin
      step.taken = level + bound.refill_less_token;
    end
    return step;
  endfunction

  function automatic logic has_token(input logic [LEVEL_W-1:0] level,
                                     input logic [SETTING_W-1:0] burst);
    return burst == '0 || level >= TOKEN;
  endfunction

  function automatic logic [LEVEL_W-1:0] take_token(
      input logic [LEVEL_W-1:0] level, input logic [SETTING_W-1:0] burst, input logic take);
    if (take && burst != '0 && level >= TOKEN) begin
      return level - TOKEN;
    end
    return level;
  endfunction

  // Ticks since the last use, modulo the wrap
  function automatic logic [TICK_W-1:0] elapsed_ticks(input logic [TICK_W-1:0] now,
                                                      input logic [TICK_W-1:0] last);
    return now - last;
  endfunction

  // Refill of one tick, for neighbours at most 255 cycles apart
  function automatic logic [REFILL_W-1:0] step_refill(input logic [TICK_W-1:0] now,
                                                      input logic [TICK_W-1:0] last,
                                                      input logic [SETTING_W-1:0] refill);
    return (now != last) ? REFILL_W'(refill) : '0;
  endfunction
endpackage
