// Rate buckets

module szp_rate
  import szp_pkg::*;
  import szp_rate_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS = 4,
    parameter int unsigned NUM_ACCOUNTS = 4096
) (
    input logic clk,
    input logic rst,

    szp_slot_if.unit            slot,
    szp_ledger_if.unit          ledger,
    szp_limit_read_if.reader    session_limits,
    szp_limit_read_if.reader    global_limits,
    szp_verdict_if.checker_port verdict,

    output logic init_busy
);

  localparam int unsigned SESSION_INDEX_W = (NUM_SESSIONS > 1) ? $clog2(NUM_SESSIONS) : 1;
  localparam int unsigned ROW_INDEX_W = (NUM_ACCOUNTS > 1) ? $clog2(NUM_ACCOUNTS) : 1;
  localparam int unsigned SETTING_STAGE = 2;
  localparam int unsigned SESSION_STAGE = 8;
  localparam int unsigned COMBINATIONS = 4;

  typedef struct packed {
    logic live;
    logic touch;
    logic use_account;
    logic is_order;
    logic [SESSION_INDEX_W-1:0] session;
    logic [TICK_W-1:0] tick;
    setting_t message_setting;
    setting_t order_setting;
  } stage_t;

  logic [CYCLE_W-1:0] cycle;
  stage_t entry;
  stage_t stage_q[1:STAGE_LEDGER];
  logic [2*$bits(setting_t)-1:0] session_rates;
  logic [2*$bits(setting_t)-1:0] account_rates;

  logic session_message_pass;
  logic session_order_pass;
  logic [1:0] account_message_pass;
  logic [1:0] account_order_pass;
  logic account_busy;
  logic check_touch;
  logic check_use_account;
  logic check_is_order;
  reason_e [COMBINATIONS-1:0] reasons;

  // Count cycles from the end of reset
  always_ff @(posedge clk) begin
    if (rst) cycle <= '0;
    else cycle <= cycle + 1'b1;
  end

  // Stage 0: gate cancels and framing rejects never use a bucket
  always_comb begin
    entry = '0;
    entry.live = 1'b1;
    entry.touch = slot.ord_valid && slot.ord_reason == REASON_NONE
        && !slot.ord.flags[FLAG_GATE_CANCEL] && !init_busy;
    entry.use_account = entry.touch && 32'(slot.ord.account) < NUM_ACCOUNTS;
    entry.is_order = slot.ord.msg_type == TYPE_NEW || slot.ord.msg_type == TYPE_REPLACE;
    entry.session = SESSION_INDEX_W'(slot.session);
    entry.tick = cycle[CYCLE_W-1:RATE_TICK_SHIFT];
  end

  // Read the settings of the record's epoch
  assign session_limits.rd_en = entry.touch;
  assign session_limits.rd_index = 16'(slot.session);
  assign session_limits.ahead_en = 1'b0;
  assign session_limits.ahead_index = '0;
  assign session_limits.rd_epoch = slot.ord_epoch;
  assign global_limits.rd_en = entry.touch;
  assign global_limits.rd_index = '0;
  assign global_limits.ahead_en = 1'b0;
  assign global_limits.ahead_index = '0;
  assign global_limits.rd_epoch = slot.ord_epoch;

  // Session entry bits 63:0 and global entry bits 95:32 hold two settings each
  assign session_rates = session_limits.rd_data[63:0];
  assign account_rates = global_limits.rd_data[95:32];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int k = 1; k <= STAGE_LEDGER; k++) stage_q[k] <= '0;
    end else begin
      stage_q[1] <= entry;
      for (int k = 2; k <= STAGE_LEDGER; k++) stage_q[k] <= stage_q[k-1];
      stage_q[SETTING_STAGE+1].message_setting <= session_rates[31:0];
      stage_q[SETTING_STAGE+1].order_setting   <= session_rates[63:32];
    end
  end

  // Session buckets in registers
  szp_rate_session #(
      .NUM_SESSIONS(NUM_SESSIONS)
  ) u_session (
      .clk(clk),
      .rst(rst),
      .touch_s8(stage_q[SESSION_STAGE].touch),
      .session_s8(stage_q[SESSION_STAGE].session),
      .tick_s8(stage_q[SESSION_STAGE].tick),
      .message_setting_s8(stage_q[SESSION_STAGE].message_setting),
      .order_setting_s8(stage_q[SESSION_STAGE].order_setting),
      .message_pass_s9(session_message_pass),
      .order_pass_s9(session_order_pass),
      .live_s10(stage_q[STAGE_LEDGER].live),
      .touch_s10(stage_q[STAGE_LEDGER].touch),
      .is_order_s10(stage_q[STAGE_LEDGER].is_order),
      .session_s10(stage_q[STAGE_LEDGER].session),
      .tick_s10(stage_q[STAGE_LEDGER].tick),
      .accept(ledger.ord_accept)
  );

  // Account buckets in a RAM
  szp_rate_account #(
      .NUM_ACCOUNTS(NUM_ACCOUNTS)
  ) u_account (
      .clk(clk),
      .rst(rst),
      .touch(entry.use_account),
      .account(ROW_INDEX_W'(slot.ord.account)),
      .is_order(entry.is_order),
      .tick(entry.tick),
      .message_setting(account_rates[31:0]),
      .order_setting(account_rates[63:32]),
      .message_pass(account_message_pass),
      .order_pass(account_order_pass),
      .accept(ledger.ord_accept),
      .init_busy(account_busy)
  );

  assign init_busy = account_busy;

  // Stage 9: lowest failing rate reason per combination
  assign check_touch = stage_q[STAGE_VERDICT].touch;
  assign check_use_account = stage_q[STAGE_VERDICT].use_account;
  assign check_is_order = stage_q[STAGE_VERDICT].is_order;

  always_comb begin
    for (int combination = 0; combination < COMBINATIONS; combination++) begin
      reasons[combination] = REASON_NONE;
      if (check_touch) begin
        if (!session_message_pass) begin
          reasons[combination] = REASON_SESSION_MSG_RATE;
        end else if (check_use_account && !account_message_pass[combination[0]]) begin
          reasons[combination] = REASON_ACCOUNT_MSG_RATE;
        end else if (check_is_order && !session_order_pass) begin
          reasons[combination] = REASON_SESSION_ORDER_RATE;
        end else if (check_is_order && check_use_account
            && !account_order_pass[combination[0]]) begin
          reasons[combination] = REASON_ACCOUNT_ORDER_RATE;
        end
      end
    end
  end

  assign verdict.reason = reasons;

endmodule
