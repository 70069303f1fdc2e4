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

  // Refill and check in one add depth: the three sums run side by side
  function automatic step_t bucket_step(input bucket_t bucket, input setting_t setting,
                                        input logic [REFILL_W-1:0] amount);
    logic [LEVEL_W+1:0] full;
    logic [LEVEL_W-1:0] sum;
    logic [LEVEL_W+1:0] less_token;
    logic [LEVEL_W+1:0] past_full;
    logic capped;
    step_t step;
    full = {2'b00, setting.burst, RATE_FRACTION_W'(0)};
    sum = bucket.level + LEVEL_W'(amount);
    less_token = {2'b00, bucket.level} + (LEVEL_W + 2)'(amount) - (LEVEL_W + 2)'(TOKEN);
    past_full = {2'b00, bucket.level} + (LEVEL_W + 2)'(amount) - full - 1'b1;
    capped = bucket.setting != setting || !past_full[LEVEL_W+1];
    step.level = capped ? full[LEVEL_W-1:0] : sum;
    step.pass = setting.burst == '0 || capped || !less_token[LEVEL_W+1];
    if (setting.burst == '0) begin
      step.taken = step.level;
    end else if (capped) begin
      step.taken = {setting.burst - 1'b1, RATE_FRACTION_W'(0)};
    end else begin
      step.taken = less_token[LEVEL_W-1:0];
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
