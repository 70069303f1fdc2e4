// Account rate buckets

module szp_rate_account
  import szp_pkg::*;
  import szp_rate_pkg::*;
#(
    parameter  int unsigned NUM_ACCOUNTS = 4096,
    localparam int unsigned ROW_INDEX_W  = (NUM_ACCOUNTS > 1) ? $clog2(NUM_ACCOUNTS) : 1
) (
    input logic clk,
    input logic rst,

    // Stage 0: a record that uses its account's buckets
    input logic                   touch,
    input logic [ROW_INDEX_W-1:0] account,
    input logic                   is_order,
    input logic [     TICK_W-1:0] tick,

    // Stage 2: the record's settings
    input setting_t message_setting,
    input setting_t order_setting,

    // Stage 9: checks, one per accept of the slot just ahead
    output logic [1:0] message_pass,
    output logic [1:0] order_pass,

    // Stage 10: decision of the record
    input logic accept,

    output logic init_busy
);

  localparam int unsigned LAST_STAGE = STAGE_LEDGER;
  localparam int unsigned SETTING_STAGE = 2;

  typedef struct packed {
    logic valid;
    logic refresh;
    logic is_order;
    logic same_previous;
    logic [ROW_INDEX_W-1:0] row;
    logic [TICK_W-1:0] tick;
    setting_t message_setting;
    setting_t order_setting;
    row_t held;
    logic [REFILL_W-1:0] message_refill;
    logic [REFILL_W-1:0] order_refill;
  } stage_t;

  stage_t stage_q[1:LAST_STAGE];
  stage_t stage_next[1:LAST_STAGE];
  logic [LAST_STAGE:1] hit;
  stage_t entry;

  logic [ROW_INDEX_W-1:0] sweep_row;
  logic [ROW_INDEX_W-1:0] refresh_row;
  logic refresh_busy;
  logic refresh;

  logic ram_read;
  logic [ROW_INDEX_W-1:0] ram_read_row;
  row_t ram_data;
  logic ram_write;
  logic [ROW_INDEX_W-1:0] ram_write_row;
  row_t ram_write_data;

  logic snoop_s1;
  row_t snoop_data_s1;

  logic writeback_valid;
  logic [ROW_INDEX_W-1:0] writeback_row;
  row_t writeback_data;

  logic previous_accept;
  logic from_writeback_next;
  setting_t source_message_setting;
  setting_t source_order_setting;
  logic [REFILL_W-1:0] source_message_refill;
  logic [REFILL_W-1:0] source_order_refill;
  bound_t previous_message_bound;
  bound_t previous_order_bound;
  bound_t held_message_bound;
  bound_t held_order_bound;
  row_t previous_post[2];
  logic [LEVEL_W-1:0] held_message_level;
  logic [LEVEL_W-1:0] held_order_level;
  step_t held_message_step;
  step_t held_order_step;
  step_t previous_message_step[2];
  step_t previous_order_step[2];
  step_t message_step[2];
  step_t order_step[2];
  row_t post[2][2];
  row_t post_q[2][2];

  // Clear every row after reset
  always_ff @(posedge clk) begin
    if (rst) begin
      init_busy <= 1'b1;
      sweep_row <= '0;
    end else if (init_busy) begin
      sweep_row <= sweep_row + 1'b1;
      if (sweep_row == ROW_INDEX_W'(NUM_ACCOUNTS - 1)) init_busy <= 1'b0;
    end
  end

  // Refresh a row in a slot that needs no account, unless a write to it is in flight
  always_comb begin
    refresh_busy = writeback_valid && writeback_row == refresh_row;
    for (int k = 1; k <= LAST_STAGE; k++) begin
      if (stage_q[k].valid && stage_q[k].row == refresh_row) refresh_busy = 1'b1;
    end
  end

  assign refresh = !touch && !init_busy && !refresh_busy;

  always_ff @(posedge clk) begin
    if (rst) begin
      refresh_row <= '0;
    end else if (!touch && !init_busy) begin
      refresh_row <= (refresh_row == ROW_INDEX_W'(NUM_ACCOUNTS - 1)) ? '0 : refresh_row + 1'b1;
    end
  end

  // Stage 0: read the row and note a write to it in flight
  always_comb begin
    entry = '0;
    entry.valid = touch || refresh;
    entry.refresh = !touch;
    entry.is_order = touch && is_order;
    entry.row = touch ? account : refresh_row;
    entry.tick = tick;
    entry.same_previous = stage_q[1].valid && stage_q[1].row == entry.row;
  end

  assign ram_read = entry.valid;
  assign ram_read_row = entry.row;

  always_ff @(posedge clk) begin
    snoop_s1 <= writeback_valid && writeback_row == entry.row;
    snoop_data_s1 <= writeback_data;
  end

  szp_ram_1r1w #(
      .DEPTH(NUM_ACCOUNTS),
      .WIDTH($bits(row_t))
  ) u_buckets (
      .clk(clk),
      .rst(rst),
      .rd_en(ram_read),
      .rd_addr(ram_read_row),
      .rd_data(ram_data),
      .wr_en(ram_write),
      .wr_addr(ram_write_row),
      .wr_data(ram_write_data)
  );

  // Stages 1 to 9: take every write to the row as it passes
  always_comb begin
    for (int k = 1; k <= LAST_STAGE; k++) begin
      stage_next[k] = stage_q[k];
      hit[k] = writeback_valid && writeback_row == stage_q[k].row;

      if (k == 1) begin
        stage_next[k].held = snoop_s1 ? snoop_data_s1 : ram_data;
      end
      if (hit[k] && k < LAST_STAGE) begin
        stage_next[k].held = writeback_data;
      end

      if (k == SETTING_STAGE && !stage_q[k].refresh) begin
        stage_next[k].message_setting = message_setting;
        stage_next[k].order_setting   = order_setting;
      end else if (k == SETTING_STAGE) begin
        stage_next[k].message_setting = stage_next[k].held.message.setting;
        stage_next[k].order_setting   = stage_next[k].held.order.setting;
      end

      // The product is one 12x16 multiply; later writers are at most one tick behind
      if (k == SETTING_STAGE) begin
        stage_next[k].message_refill =
            REFILL_W'(elapsed_ticks(stage_q[k].tick, stage_next[k].held.tick)) *
            REFILL_W'(stage_next[k].message_setting.refill);
        stage_next[k].order_refill =
            REFILL_W'(elapsed_ticks(stage_q[k].tick, stage_next[k].held.tick)) *
            REFILL_W'(stage_next[k].order_setting.refill);
      end else if (hit[k] && k > SETTING_STAGE && k < LAST_STAGE) begin
        stage_next[k].message_refill =
            step_refill(stage_q[k].tick, writeback_data.tick, stage_q[k].message_setting.refill);
        stage_next[k].order_refill =
            step_refill(stage_q[k].tick, writeback_data.tick, stage_q[k].order_setting.refill);
      end
    end
  end

  // Stage 8: fix the limits of the next step for both rows it can start from
  // The row two slots ahead is written back exactly when stage 9 looks at it, so the match is
  // taken here from the stages to keep the compare off the stage 9 path.
  assign from_writeback_next = stage_q[LAST_STAGE].valid
      && stage_q[LAST_STAGE].row == stage_q[LAST_STAGE-2].row;

  always_comb begin
    if (from_writeback_next) begin
      source_message_setting = stage_q[LAST_STAGE].message_setting;
      source_order_setting = stage_q[LAST_STAGE].order_setting;
      source_message_refill = step_refill(
        stage_q[LAST_STAGE-2].tick,
        stage_q[LAST_STAGE].tick,
        stage_q[LAST_STAGE-2].message_setting.refill
      );
      source_order_refill = step_refill(
        stage_q[LAST_STAGE-2].tick,
        stage_q[LAST_STAGE].tick,
        stage_q[LAST_STAGE-2].order_setting.refill
      );
    end else begin
      source_message_setting = stage_next[LAST_STAGE-2].held.message.setting;
      source_order_setting = stage_next[LAST_STAGE-2].held.order.setting;
      source_message_refill = stage_next[LAST_STAGE-2].message_refill;
      source_order_refill = stage_next[LAST_STAGE-2].order_refill;
    end
  end

  // Choose the starting level before the stage 9 register. The written-back row
  // would otherwise reach the stage 9 adders through a wide select.
  always_ff @(posedge clk) begin
    if (from_writeback_next) begin
      held_message_level <= post_q[previous_accept][accept].message.level;
      held_order_level   <= post_q[previous_accept][accept].order.level;
    end else begin
      held_message_level <= stage_next[LAST_STAGE-2].held.message.level;
      held_order_level   <= stage_next[LAST_STAGE-2].held.order.level;
    end
  end

  always_ff @(posedge clk) begin
    held_message_bound <= bucket_bound(
        source_message_setting, stage_q[LAST_STAGE-2].message_setting, source_message_refill
    );
    held_order_bound <= bucket_bound(
        source_order_setting, stage_q[LAST_STAGE-2].order_setting, source_order_refill
    );
    previous_message_bound <= bucket_bound(
        stage_q[LAST_STAGE-1].message_setting,
        stage_q[LAST_STAGE-2].message_setting,
        step_refill(
            stage_q[LAST_STAGE-2].tick,
            stage_q[LAST_STAGE-1].tick,
            stage_q[LAST_STAGE-2].message_setting.refill)
    );
    previous_order_bound <= bucket_bound(
        stage_q[LAST_STAGE-1].order_setting,
        stage_q[LAST_STAGE-2].order_setting,
        step_refill(
            stage_q[LAST_STAGE-2].tick,
            stage_q[LAST_STAGE-1].tick,
            stage_q[LAST_STAGE-2].order_setting.refill)
    );
  end

  // Stage 9: step from the held row and from both rows of the slot just ahead
  assign previous_post[0] = post_q[previous_accept][0];
  assign previous_post[1] = post_q[previous_accept][1];

  always_comb begin
    held_message_step = bucket_step(held_message_level, stage_q[LAST_STAGE-1].message_setting.burst,
                                    held_message_bound);
    held_order_step =
        bucket_step(held_order_level, stage_q[LAST_STAGE-1].order_setting.burst, held_order_bound);
    for (int a = 0; a < 2; a++) begin
      previous_message_step[a] = bucket_step(
        previous_post[a].message.level,
        stage_q[LAST_STAGE-1].message_setting.burst,
        previous_message_bound
      );
      previous_order_step[a] = bucket_step(
        previous_post[a].order.level,
        stage_q[LAST_STAGE-1].order_setting.burst,
        previous_order_bound
      );
    end
  end

  // Take the slot ahead's result when it holds the same row, for both of its accepts
  always_comb begin
    for (int a = 0; a < 2; a++) begin
      if (stage_q[LAST_STAGE-1].same_previous) begin
        message_step[a] = previous_message_step[a];
        order_step[a]   = previous_order_step[a];
      end else begin
        message_step[a] = held_message_step;
        order_step[a]   = held_order_step;
      end
      message_pass[a] = !stage_q[LAST_STAGE-1].valid || stage_q[LAST_STAGE-1].refresh
          || message_step[a].pass;
      order_pass[a] = !stage_q[LAST_STAGE-1].valid || stage_q[LAST_STAGE-1].refresh
          || order_step[a].pass;
      for (int own = 0; own < 2; own++) begin
        post[a][own].tick = stage_q[LAST_STAGE-1].tick;
        post[a][own].message.setting = stage_q[LAST_STAGE-1].message_setting;
        post[a][own].message.level = !stage_q[LAST_STAGE-1].refresh && message_step[a].pass
            ? message_step[a].taken : message_step[a].level;
        post[a][own].order.setting = stage_q[LAST_STAGE-1].order_setting;
        post[a][own].order.level = own == 1 && stage_q[LAST_STAGE-1].is_order && order_step[a].pass
            ? order_step[a].taken : order_step[a].level;
      end
    end
  end

  // Advance the stages
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int k = 1; k <= LAST_STAGE; k++) stage_q[k] <= '0;
    end else begin
      stage_q[1] <= entry;
      for (int k = 2; k <= LAST_STAGE; k++) stage_q[k] <= stage_next[k-1];
    end
  end

  always_ff @(posedge clk) begin
    post_q <= post;
  end

  // Stage 10: select by the decisions and write back a cycle later
  always_ff @(posedge clk) begin
    if (rst) begin
      previous_accept <= 1'b0;
      writeback_valid <= 1'b0;
    end else begin
      previous_accept <= accept;
      writeback_valid <= stage_q[LAST_STAGE].valid;
    end
  end

  always_ff @(posedge clk) begin
    writeback_row  <= stage_q[LAST_STAGE].row;
    writeback_data <= post_q[previous_accept][accept];
  end

  always_comb begin
    ram_write = writeback_valid;
    ram_write_row = writeback_row;
    ram_write_data = writeback_data;
    if (init_busy) begin
      ram_write = 1'b1;
      ram_write_row = sweep_row;
      ram_write_data = '0;
    end
  end

endmodule
