// Session rate buckets

module szp_rate_session
  import szp_pkg::*;
  import szp_rate_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS = 4,
    localparam int unsigned SESSION_INDEX_W = (NUM_SESSIONS > 1) ? $clog2(NUM_SESSIONS) : 1
) (
    input logic clk,
    input logic rst,

    // Stage 8: the record looks at its session's registers
    input logic                           touch_s8,
    input logic     [SESSION_INDEX_W-1:0] session_s8,
    input logic     [         TICK_W-1:0] tick_s8,
    input setting_t                       message_setting_s8,
    input setting_t                       order_setting_s8,

    // Stage 9: checks
    output logic message_pass_s9,
    output logic order_pass_s9,

    // Stage 10: every slot updates its session
    input logic                       live_s10,
    input logic                       touch_s10,
    input logic                       is_order_s10,
    input logic [SESSION_INDEX_W-1:0] session_s10,
    input logic [         TICK_W-1:0] tick_s10,
    input logic                       accept
);

  bucket_t message_bucket[NUM_SESSIONS];
  bucket_t order_bucket[NUM_SESSIONS];
  logic [TICK_W-1:0] last_tick[NUM_SESSIONS];

  bucket_t message_now;
  bucket_t order_now;
  logic [TICK_W-1:0] tick_now;

  logic [LEVEL_W-1:0] message_level_s9;
  logic [LEVEL_W-1:0] order_level_s9;
  setting_t message_setting_s9;
  setting_t order_setting_s9;
  logic touch_s9;

  logic [LEVEL_W-1:0] message_level_s10;
  logic [LEVEL_W-1:0] order_level_s10;
  setting_t message_setting_s10;
  setting_t order_setting_s10;

  bucket_t message_idle;
  bucket_t order_idle;

  // Refill to the record's tick
  assign message_now = message_bucket[session_s8];
  assign order_now = order_bucket[session_s8];
  assign tick_now = last_tick[session_s8];

  always_ff @(posedge clk) begin
    touch_s9 <= touch_s8;
    message_setting_s9 <= message_setting_s8;
    order_setting_s9 <= order_setting_s8;
    message_level_s9 <= refill_level(
        message_now, message_setting_s8, step_refill(tick_s8, tick_now, message_setting_s8.refill)
    );
    order_level_s9 <= refill_level(
        order_now, order_setting_s8, step_refill(tick_s8, tick_now, order_setting_s8.refill)
    );
  end

  // Check at stage 9
  assign message_pass_s9 = !touch_s9 || has_token(message_level_s9, message_setting_s9.burst);
  assign order_pass_s9   = !touch_s9 || has_token(order_level_s9, order_setting_s9.burst);

  always_ff @(posedge clk) begin
    message_level_s10 <= take_token(message_level_s9, message_setting_s9.burst, touch_s9);
    order_level_s10 <= order_level_s9;
    message_setting_s10 <= message_setting_s9;
    order_setting_s10 <= order_setting_s9;
  end

  // Refresh a slot without a record with the stored setting
  always_comb begin
    message_idle = message_bucket[session_s10];
    order_idle = order_bucket[session_s10];
    message_idle.level = refill_level(
      message_idle,
      message_idle.setting,
      step_refill(
        tick_s10, last_tick[session_s10], message_idle.setting.refill)
    );
    order_idle.level = refill_level(
      order_idle,
      order_idle.setting,
      step_refill(
        tick_s10, last_tick[session_s10], order_idle.setting.refill)
    );
  end

  // Write back at the ledger stage
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        message_bucket[s] <= '0;
        order_bucket[s] <= '0;
        last_tick[s] <= '0;
      end
    end else if (live_s10) begin
      last_tick[session_s10] <= tick_s10;
      if (touch_s10) begin
        message_bucket[session_s10] <= '{level: message_level_s10, setting: message_setting_s10};
        order_bucket[session_s10] <= '{
            level: take_token(order_level_s10, order_setting_s10.burst, accept && is_order_s10),
            setting: order_setting_s10
        };
      end else begin
        message_bucket[session_s10] <= message_idle;
        order_bucket[session_s10]   <= order_idle;
      end
    end
  end

endmodule
