// Exposure forwarding checks against a serial account ledger

module szp_exposure_proof_chk
  import szp_pkg::*;
  import szp_exposure_pkg::*;
#(
    parameter int unsigned NUM_ACCOUNTS = 4096,
    localparam int unsigned ACCOUNT_INDEX_W = (NUM_ACCOUNTS > 1) ? $clog2(NUM_ACCOUNTS) : 1
) (
    input logic clk,
    input logic rst,
    input logic init_busy,

    // Slot
    input logic ord_valid,
    input reason_e ord_reason,
    input logic [ACCOUNT_FIELD_W-1:0] ord_account,
    input logic exe_valid,
    input reason_e exe_reason,
    input logic [ACCOUNT_FIELD_W-1:0] exe_account,
    input logic [TYPE_W-1:0] exe_type,
    input logic [SIDE_W-1:0] exe_side,

    // Fill notional at stage 4, lane deltas at stage 8, decision at L
    input logic [NOTIONAL_W-1:0] fill_notional,
    input logic risk_check,
    input logic order_sell,
    input logic [NOTIONAL_W-1:0] reserve_delta,
    input logic exec_apply,
    input logic exec_sell,
    input logic [NOTIONAL_W-1:0] release_notional,
    input logic [1:0] release_alt_on,
    input logic [NOTIONAL_W-1:0] release_notional_alt,
    input logic ord_accept,

    // Ledger writes at L
    input logic order_write,
    input logic [ACCOUNT_INDEX_W-1:0] order_index,
    input account_order_t order_data,
    input logic exec_write,
    input logic [ACCOUNT_INDEX_W-1:0] exec_index,
    // The gross is left to the unit checker
    // verilator lint_off UNUSEDSIGNAL
    input account_exec_t exec_data
    // verilator lint_on UNUSEDSIGNAL
);
  localparam int unsigned DEPTH = STAGE_LEDGER;
  localparam int unsigned FILL_STAGE = 4;
  localparam int unsigned DELTA_STAGE = 8;

  typedef struct packed {
    logic ord_active;
    logic [ACCOUNT_FIELD_W-1:0] ord_account;
    logic exe_active;
    logic [ACCOUNT_FIELD_W-1:0] exe_account;
    logic fill_on;
    logic fill_sell;
    logic [NOTIONAL_W-1:0] fill;
    logic order_on;
    logic order_sell;
    logic [NOTIONAL_W-1:0] reserve;
    logic exec_sell;
    logic [NOTIONAL_W-1:0] release_main;
    logic [NOTIONAL_W-1:0] release_alt;
    logic [1:0] alt_on;
  } record_t;

  record_t entering;
  record_t record_q[1:DEPTH];

  // One fill applied to a net that sticks at its ends
  function automatic notional_t net_step(input notional_t value, input logic sell,
                                         input notional_t fill);
    logic signed [LEDGER_NOTIONAL_W:0] result;
    if (value == NET_MAX || value == NET_MIN) return value;
    result = $signed({value[LEDGER_NOTIONAL_W-1], value});
    result = sell ? result - $signed({1'b0, fill}) : result + $signed({1'b0, fill});
    if (result >= $signed({1'b0, NET_MAX})) return NET_MAX;
    if (result <= $signed({1'b1, NET_MIN})) return NET_MIN;
    return result[LEDGER_NOTIONAL_W-1:0];
  endfunction

  always_comb begin
    entering = '0;
    entering.ord_active = ord_valid && ord_reason == REASON_NONE && !init_busy;
    entering.ord_account = ord_account;
    entering.exe_active = exe_valid && exe_reason == REASON_NONE && !init_busy;
    entering.exe_account = exe_account;
    entering.fill_on = exe_type == EXEC_PARTIAL_FILL || exe_type == EXEC_FILL;
    entering.fill_sell = exe_side == SIDE_SELL;
  end

  // Follow each record and take its amounts where its lanes give them
  always_ff @(posedge clk) begin
    record_q[1] <= entering;
    for (int stage = 2; stage <= DEPTH; stage++) begin
      record_q[stage] <= record_q[stage-1];
    end
    record_q[FILL_STAGE+1].fill <= fill_notional;
    record_q[DELTA_STAGE+1].order_on <= record_q[DELTA_STAGE].ord_active && risk_check;
    record_q[DELTA_STAGE+1].order_sell <= order_sell;
    record_q[DELTA_STAGE+1].reserve <= reserve_delta;
    record_q[DELTA_STAGE+1].exec_sell <= exec_sell;
    record_q[DELTA_STAGE+1].release_main <= exec_apply ? release_notional : '0;
    record_q[DELTA_STAGE+1].release_alt <= exec_apply ? release_notional_alt : '0;
    record_q[DELTA_STAGE+1].alt_on <= exec_apply ? release_alt_on : '0;
    if (rst) begin
      for (int stage = 1; stage <= DEPTH; stage++) begin
        record_q[stage].ord_active <= 1'b0;
        record_q[stage].exe_active <= 1'b0;
      end
    end
  end

  // Account ledger applied one record at a time, the report before the order
  notional_t reserved_buy[NUM_ACCOUNTS];
  notional_t reserved_sell[NUM_ACCOUNTS];
  notional_t released_buy[NUM_ACCOUNTS];
  notional_t released_sell[NUM_ACCOUNTS];
  notional_t net[NUM_ACCOUNTS];
  logic accept_one_q;
  logic accept_two_q;

  record_t at_ledger;
  logic accepted;
  logic order_expected_write;
  logic exec_expected_write;
  logic [ACCOUNT_INDEX_W-1:0] order_account;
  logic [ACCOUNT_INDEX_W-1:0] exec_account;
  logic alt;
  notional_t release_amount;
  account_order_t order_expected;
  // verilator lint_off UNUSEDSIGNAL
  account_exec_t exec_expected;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    at_ledger = record_q[DEPTH];
    accepted = ord_accept && at_ledger.ord_active;
    order_account = at_ledger.ord_account[ACCOUNT_INDEX_W-1:0];
    exec_account = at_ledger.exe_account[ACCOUNT_INDEX_W-1:0];
    order_expected_write = accepted && at_ledger.order_on
        && at_ledger.ord_account < ACCOUNT_FIELD_W'(NUM_ACCOUNTS);
    exec_expected_write = at_ledger.exe_active
        && at_ledger.exe_account < ACCOUNT_FIELD_W'(NUM_ACCOUNTS);

    alt = (at_ledger.alt_on[0] && accept_one_q) || (at_ledger.alt_on[1] && accept_two_q);
    release_amount = nwiden(alt ? at_ledger.release_alt : at_ledger.release_main);

    exec_expected = '0;
    exec_expected.released_buy = released_buy[exec_account]
        + (at_ledger.exec_sell ? '0 : release_amount);
    exec_expected.released_sell = released_sell[exec_account]
        + (at_ledger.exec_sell ? release_amount : '0);
    exec_expected.net = net[exec_account];
    if (at_ledger.fill_on) begin
      exec_expected.net = net_step(net[exec_account], at_ledger.fill_sell, nwiden(at_ledger.fill));
    end

    order_expected.reserved_buy = reserved_buy[order_account]
        + (at_ledger.order_sell ? '0 : nwiden(at_ledger.reserve));
    order_expected.reserved_sell = reserved_sell[order_account]
        + (at_ledger.order_sell ? nwiden(at_ledger.reserve) : '0);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      accept_one_q <= 1'b0;
      accept_two_q <= 1'b0;
      for (int a = 0; a < int'(NUM_ACCOUNTS); a++) begin
        reserved_buy[a]  <= '0;
        reserved_sell[a] <= '0;
        released_buy[a]  <= '0;
        released_sell[a] <= '0;
        net[a]           <= '0;
      end
    end else begin
      accept_one_q <= accepted;
      accept_two_q <= accept_one_q;
      if (exec_expected_write) begin
        released_buy[exec_account]  <= exec_expected.released_buy;
        released_sell[exec_account] <= exec_expected.released_sell;
        net[exec_account]           <= exec_expected.net;
      end
      if (order_expected_write) begin
        reserved_buy[order_account]  <= order_expected.reserved_buy;
        reserved_sell[order_account] <= order_expected.reserved_sell;
      end
    end
  end

  // Check that L writes the ledger as read plus exactly the deltas applied ahead of it
  assert property (@(posedge clk) disable iff (rst) order_write == order_expected_write)
  else $error("szp_exposure_proof_chk: account reservation write %0b, expected %0b", order_write,
              order_expected_write);

  assert property (@(posedge clk) disable iff (rst)
      order_expected_write |-> order_index == order_account && order_data == order_expected)
  else $error("szp_exposure_proof_chk: account %0d reserved %0h/%0h, expected %0h/%0h",
              order_account, order_data.reserved_buy, order_data.reserved_sell,
              order_expected.reserved_buy, order_expected.reserved_sell);

  assert property (@(posedge clk) disable iff (rst) exec_write == exec_expected_write)
  else $error("szp_exposure_proof_chk: account release write %0b, expected %0b", exec_write,
              exec_expected_write);

  assert property (@(posedge clk) disable iff (rst)
      exec_expected_write |-> exec_index == exec_account
      && exec_data.released_buy == exec_expected.released_buy
      && exec_data.released_sell == exec_expected.released_sell
      && exec_data.net == exec_expected.net)
  else $error("szp_exposure_proof_chk: account %0d released %0h/%0h net %0h, expected %0h/%0h %0h",
              exec_account, exec_data.released_buy, exec_data.released_sell, exec_data.net,
              exec_expected.released_buy, exec_expected.released_sell, exec_expected.net);

endmodule

bind szp_exposure szp_exposure_proof_chk #(
    .NUM_ACCOUNTS(NUM_ACCOUNTS)
) u_exposure_proof_chk (
    .clk                 (clk),
    .rst                 (rst),
    .init_busy           (init_busy),
    .ord_valid           (slot.ord_valid),
    .ord_reason          (slot.ord_reason),
    .ord_account         (slot.ord.account),
    .exe_valid           (slot.exe_valid),
    .exe_reason          (slot.exe_reason),
    .exe_account         (slot.exe.account),
    .exe_type            (slot.exe.msg_type),
    .exe_side            (slot.exe.side),
    .fill_notional       (fill_notional),
    .risk_check          (order_ctx.risk_check),
    .order_sell          (order_ctx.sell),
    .reserve_delta       (order_ctx.reserve_delta),
    .exec_apply          (exec_delta.apply),
    .exec_sell           (exec_delta.sell),
    .release_notional    (exec_delta.release_notional),
    .release_alt_on      (exec_delta.release_alt_on),
    .release_notional_alt(exec_delta.release_notional_alt),
    .ord_accept          (ledger.ord_accept),
    .order_write         (ledger_event.order_account),
    .order_index         (stage_q[WINDOW].ord_account[ACCOUNT_INDEX_W-1:0]),
    .order_data          (ledger_event.account_order),
    .exec_write          (ledger_event.exec_account),
    .exec_index          (stage_q[WINDOW].exe_account[ACCOUNT_INDEX_W-1:0]),
    .exec_data           (ledger_event.account_exec)
);
