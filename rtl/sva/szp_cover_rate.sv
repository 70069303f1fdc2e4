// Token bucket cover points

module szp_cover_rate
  import szp_rate_pkg::*;
(
    input logic              clk,
    input logic              rst,
    input logic              refill_valid,
    input logic [TICK_W-1:0] refill_tick,
    input logic [TICK_W-1:0] held_tick,
    input logic              refill_nonzero
);

  // The record's tick has wrapped below the bucket's last tick
  c_refill_across_wrap :
  cover property (@(posedge clk) disable iff (rst)
      refill_valid && refill_tick < held_tick && refill_nonzero);

endmodule

bind szp_rate_account szp_cover_rate u_cover_rate (
    .clk           (clk),
    .rst           (rst),
    .refill_valid  (stage_q[SETTING_STAGE].valid),
    .refill_tick   (stage_q[SETTING_STAGE].tick),
    .held_tick     (stage_next[SETTING_STAGE].held.tick),
    .refill_nonzero(stage_next[SETTING_STAGE].message_refill != '0
        || stage_next[SETTING_STAGE].order_refill != '0)
);
