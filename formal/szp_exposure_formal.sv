// Exposure forwarding formal harness

module szp_exposure_formal
  import szp_pkg::*;
  import szp_exposure_pkg::*;
#(
    parameter int unsigned NUM_ACCOUNTS = 2,
    parameter int unsigned NUM_HANDLES  = 2
) (
    input logic clk,
    input logic rst,

    // Slot
    input logic slot_valid,
    input logic [SESSION_W-1:0] slot_session,
    input logic ord_valid,
    input order_rec_t ord,
    input logic ord_rejected,
    input logic [EPOCH_W-1:0] ord_epoch,
    input logic exe_valid,
    input exec_rec_t exe,
    input logic exe_rejected,
    input logic rb_valid,
    input logic [1:0] rb_table,
    input logic [31:0] rb_index,
    input logic [INSTRUMENT_ID_W-1:0] rb_key,

    // Lookup, limits and the lanes of the order table and execution unit
    input logic ord_ai_hit,
    input logic [AI_INDEX_W-1:0] ord_ai_index,
    input logic exe_ai_hit,
    input logic [AI_INDEX_W-1:0] exe_ai_index,
    input logic exe_position_full,
    input logic ord_ai_write_valid,
    input logic [AI_INDEX_W-1:0] ord_ai_write_index,
    input logic exe_ai_write_valid,
    input logic [AI_INDEX_W-1:0] exe_ai_write_index,
    input logic [LIMIT_ENTRY_W-1:0] account_limit_data,
    input logic [LIMIT_ENTRY_W-1:0] instrument_limit_data,
    input logic risk_check,
    input logic order_sell,
    input logic [NOTIONAL_W-1:0] reserve_delta,
    input logic [POSITION_W-1:0] qty_delta,
    input logic exec_apply,
    input logic exec_sell,
    input logic [NOTIONAL_W-1:0] release_notional,
    input logic [POSITION_W-1:0] release_qty,
    input logic [1:0] release_alt_on,
    input logic [NOTIONAL_W-1:0] release_notional_alt,
    input logic [POSITION_W-1:0] release_qty_alt,

    // Decision at L
    input logic ord_accept
);
  localparam int unsigned ACCOUNT_INDEX_W = $clog2(NUM_ACCOUNTS);
  localparam int unsigned DEPTH = STAGE_LEDGER;
  localparam int unsigned FILL_STAGE = 4;
  localparam int unsigned DELTA_STAGE = 8;

  logic init_busy;

  szp_slot_if slot (.clk(clk));
  szp_lookup_if lookup (.clk(clk));
  szp_limit_read_if #(.INDEX_W(ACCOUNT_FIELD_W)) account_limits (.clk(clk));
  szp_limit_read_if #(.INDEX_W(INSTRUMENT_INDEX_W)) instrument_limits (.clk(clk));
  szp_order_ctx_if order_ctx (.clk(clk));
  szp_exec_delta_if exec_delta (.clk(clk));
  szp_ledger_if ledger (.clk(clk));
  szp_verdict_if verdict (.clk(clk));
  szp_hash_update_if hash_update (.clk(clk));
  szp_readback_if readback (.clk(clk));

  // Drive the environment freely
  always_comb begin
    slot.slot_valid = slot_valid;
    slot.session = slot_session;
    slot.ord_valid = ord_valid;
    slot.ord = ord;
    slot.ord_reason = ord_rejected ? REASON_MALFORMED_LENGTH : REASON_NONE;
    slot.ord_launch = '0;
    slot.ord_epoch = ord_epoch;
    slot.exe_valid = exe_valid;
    slot.exe = exe;
    slot.exe_reason = exe_rejected ? REASON_MALFORMED_LENGTH : REASON_NONE;
    slot.exe_launch = '0;
    slot.rb_valid = rb_valid;
    slot.rb_table = rb_table;
    slot.rb_index = rb_index;
    slot.rb_key = rb_key;

    lookup.ord_instr_hit = 1'b0;
    lookup.ord_instr_index = '0;
    lookup.ord_coid_hit = 1'b0;
    lookup.ord_coid_handle = '0;
    lookup.ord_coid_generation = '0;
    lookup.ord_ai_hit = ord_ai_hit;
    lookup.ord_ai_index = ord_ai_index;
    lookup.exe_ai_hit = exe_ai_hit;
    lookup.exe_ai_index = exe_ai_index;
    lookup.ord_reason = '{default: REASON_NONE};
    lookup.exe_position_full = exe_position_full;
    lookup.ord_ai_write_valid = ord_ai_write_valid;
    lookup.ord_ai_write_index = ord_ai_write_index;
    lookup.exe_ai_write_valid = exe_ai_write_valid;
    lookup.exe_ai_write_index = exe_ai_write_index;

    account_limits.rd_data = account_limit_data;
    instrument_limits.rd_en = 1'b0;
    instrument_limits.rd_index = '0;
    instrument_limits.rd_epoch = '0;
    instrument_limits.rd_data = instrument_limit_data;

    order_ctx.risk_check = risk_check;
    order_ctx.sell = order_sell;
    order_ctx.reserve_delta = reserve_delta;
    order_ctx.qty_delta = qty_delta;
    order_ctx.handle = '0;
    order_ctx.generation = '0;
    order_ctx.matched = '0;

    exec_delta.apply = exec_apply;
    exec_delta.sell = exec_sell;
    exec_delta.release_notional = release_notional;
    exec_delta.release_qty = release_qty;
    exec_delta.release_alt_on = release_alt_on;
    exec_delta.release_notional_alt = release_notional_alt;
    exec_delta.release_qty_alt = release_qty_alt;
    exec_delta.fill = 1'b0;
    exec_delta.fill_qty = '0;
    exec_delta.fill_notional = '0;
    exec_delta.anomaly = '0;

    ledger.slot_valid = 1'b1;
    ledger.session = '0;
    ledger.ord_valid = 1'b1;
    ledger.ord_accept = ord_accept;
    ledger.ord_reason = REASON_NONE;
    ledger.exe_valid = 1'b1;

    readback.req_valid = 1'b0;
    readback.req_table = '0;
    readback.req_index = '0;
    readback.req_key = '0;
  end

  szp_exposure #(
      .NUM_ACCOUNTS(NUM_ACCOUNTS),
      .NUM_HANDLES (NUM_HANDLES)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .slot             (slot),
      .lookup           (lookup),
      .account_limits   (account_limits),
      .instrument_limits(instrument_limits),
      .order_ctx        (order_ctx),
      .exec_delta       (exec_delta),
      .ledger           (ledger),
      .verdict          (verdict),
      .hash_update      (hash_update),
      .readback         (readback),
      .init_busy        (init_busy)
  );

  // Start in reset, and reset only there
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    assume (rst == !started);
  end

  // Keep fills below 2^FILL_W, as the multiplier's products are
  always_comb begin
    assume ((nwiden({exe.last_price, exe.last_qty}) >> FILL_W) == '0);
  end

  // Each record as the harness follows it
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
    entering.ord_active = ord_valid && !ord_rejected && !init_busy;
    entering.ord_account = ord.account;
    entering.exe_active = exe_valid && !exe_rejected && !init_busy;
    entering.exe_account = exe.account;
    entering.fill_on = exe.msg_type == EXEC_PARTIAL_FILL || exe.msg_type == EXEC_FILL;
    entering.fill_sell = exe.side == SIDE_SELL;
    entering.fill = {exe.last_price, exe.last_qty};
  end

  // Follow the records and take each lane's delta at stage 8
  always_ff @(posedge clk) begin
    record_q[1] <= entering;
    for (int stage = 2; stage <= DEPTH; stage++) begin
      record_q[stage] <= record_q[stage-1];
    end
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

  // Ledger of every account as the records have changed it, one record at a time
  notional_t reserved_buy[NUM_ACCOUNTS];
  notional_t reserved_sell[NUM_ACCOUNTS];
  notional_t released_buy[NUM_ACCOUNTS];
  notional_t released_sell[NUM_ACCOUNTS];
  notional_t net[NUM_ACCOUNTS];
  logic accept_one_q;
  logic accept_two_q;

  record_t at_ledger;
  logic accepted;
  logic order_ok;
  logic exec_ok;
  logic [ACCOUNT_INDEX_W-1:0] order_account;
  logic [ACCOUNT_INDEX_W-1:0] exec_account;
  logic order_write;
  logic exec_write;
  logic alt;
  notional_t release_amount;
  account_order_t order_expected;
  account_exec_t exec_expected;

  // Apply the record at L: its report first, then its order
  always_comb begin
    at_ledger = record_q[DEPTH];
    accepted = ord_accept && at_ledger.ord_active;
    order_ok = at_ledger.ord_account < ACCOUNT_FIELD_W'(NUM_ACCOUNTS);
    exec_ok = at_ledger.exe_account < ACCOUNT_FIELD_W'(NUM_ACCOUNTS);
    order_account = at_ledger.ord_account[ACCOUNT_INDEX_W-1:0];
    exec_account = at_ledger.exe_account[ACCOUNT_INDEX_W-1:0];
    order_write = accepted && at_ledger.order_on && order_ok;
    exec_write = at_ledger.exe_active && exec_ok;

    alt = (at_ledger.alt_on[0] && accept_one_q) || (at_ledger.alt_on[1] && accept_two_q);
    release_amount = nwiden(alt ? at_ledger.release_alt : at_ledger.release_main);

    exec_expected.released_buy = released_buy[exec_account]
        + (at_ledger.exec_sell ? '0 : release_amount);
    exec_expected.released_sell = released_sell[exec_account]
        + (at_ledger.exec_sell ? release_amount : '0);
    exec_expected.net = net[exec_account];
    if (at_ledger.fill_on) begin
      exec_expected.net = net_step(net[exec_account], at_ledger.fill_sell, nwiden(at_ledger.fill));
    end
    exec_expected.gross = '0;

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
      if (exec_write) begin
        released_buy[exec_account]  <= exec_expected.released_buy;
        released_sell[exec_account] <= exec_expected.released_sell;
        net[exec_account]           <= exec_expected.net;
      end
      if (order_write) begin
        reserved_buy[order_account]  <= order_expected.reserved_buy;
        reserved_sell[order_account] <= order_expected.reserved_sell;
      end
    end
  end

  // Properties: what L writes is the ledger before it plus this record's own delta
  always_comb begin
    if (started && !rst) begin
`ifdef CHECK_ORDER
      assert (dut.ledger_event.order_account == order_write);
      if (order_write) begin
        assert (dut.u_ledger.account_order_index == order_account);
        assert (dut.ledger_event.account_order == order_expected);
      end
`endif
`ifdef CHECK_RELEASE
      assert (dut.ledger_event.exec_account == exec_write);
      if (exec_write) begin
        assert (dut.u_ledger.account_exec_index == exec_account);
        assert (dut.ledger_event.account_exec.released_buy == exec_expected.released_buy);
        assert (dut.ledger_event.account_exec.released_sell == exec_expected.released_sell);
      end
`endif
`ifdef CHECK_NET
      if (exec_write) assert (dut.ledger_event.account_exec.net == exec_expected.net);
`endif
    end
  end

`ifdef ORDER_INDUCTION
  // Invariants that tie the order half of the pipeline to the serial ledger
  localparam int unsigned SWEEP_ROWS = (NUM_ACCOUNTS > NUM_HANDLES) ? NUM_ACCOUNTS : NUM_HANDLES;

  account_order_t serial_order[NUM_ACCOUNTS];
  account_order_t stored_order[NUM_ACCOUNTS];
  account_order_t ahead_reserve;
  account_order_t own_reserve;
  logic [ACCOUNT_INDEX_W-1:0] stage_account[1:DEPTH];
  logic stage_known[1:DEPTH];

  always_comb begin
    for (int a = 0; a < int'(NUM_ACCOUNTS); a++) begin
      serial_order[a].reserved_buy = reserved_buy[a];
      serial_order[a].reserved_sell = reserved_sell[a];
      stored_order[a] = dut.u_ledger.u_account_order.g_array.mem[a];
      if (dut.u_ledger.account_order_write_q && dut.u_ledger.account_order_index_q == a) begin
        stored_order[a] = dut.u_ledger.account_order_data_q;
      end
    end
    for (int stage = 1; stage <= int'(DEPTH); stage++) begin
      stage_account[stage] = record_q[stage].ord_account[ACCOUNT_INDEX_W-1:0];
      stage_known[stage] = record_q[stage].ord_active
          && record_q[stage].ord_account < ACCOUNT_FIELD_W'(NUM_ACCOUNTS);
    end
  end

  always_comb begin
    ahead_reserve = '0;
    own_reserve = '0;
    if (started && !rst) begin
      // Harness records, accepts and the slots of the unit agree
      assert (accept_one_q == dut.accept_one_q && accept_two_q == dut.accept_two_q);
      for (int stage = 1; stage <= int'(DEPTH); stage++) begin
        assert (record_q[stage].ord_active == dut.stage_q[stage].ord_active);
        if (record_q[stage].ord_active) begin
          assert (record_q[stage].ord_account == dut.stage_q[stage].ord_account);
          assert (dut.stage_q[stage].ord_account_ok
                  == (record_q[stage].ord_account < ACCOUNT_FIELD_W'(NUM_ACCOUNTS)));
          if (stage > int'(DELTA_STAGE)) begin
            assert (record_q[stage].order_on == dut.stage_q[stage].delta.order_on);
            assert (record_q[stage].order_sell == dut.stage_q[stage].delta.order_sell);
            assert (nwiden(record_q[stage].reserve) == dut.stage_q[stage].delta.reserve);
          end
          for (int j = 1; stage + j <= int'(DEPTH); j++) begin
            assert (dut.stage_q[stage].ord_match.order_account[j]
                    == (dut.stage_q[stage+j].ord_active
                        && dut.stage_q[stage+j].ord_account == dut.stage_q[stage].ord_account));
          end
        end
      end
      assert (dut.u_ledger.u_account_order.g_array.read_enable_a
              == (dut.stage_q[4].ord_active || dut.stage_q[4].rb_active));
      if (stage_known[4]) begin
        assert (dut.u_ledger.u_account_order.g_array.read_addr_a == stage_account[4]);
      end
      assert (dut.row_read_q[0] == (dut.stage_q[5].ord_active || dut.stage_q[5].rb_active));
      assert (dut.row_valid_q[0] == (dut.stage_q[6].ord_active || dut.stage_q[6].rb_active));

      // Ledger rows, with the write-back register ahead of the RAM
      if (dut.init_busy) begin
        assert (32'(dut.u_ledger.sweep_row) < SWEEP_ROWS);
        assert (!dut.u_ledger.account_order_write_q);
        for (int a = 0; a < int'(NUM_ACCOUNTS); a++) begin
          assert (serial_order[a] == '0);
          if (a < int'(dut.u_ledger.sweep_row)) assert (stored_order[a] == '0);
        end
        for (int stage = 1; stage <= int'(DEPTH); stage++) begin
          assert (!dut.stage_q[stage].ord_active && !dut.stage_q[stage].rb_active);
        end
      end else begin
        for (int a = 0; a < int'(NUM_ACCOUNTS); a++) begin
          assert (stored_order[a] == serial_order[a]);
        end
      end

      // Rows on their way from the RAM, and the lane's view from then on
      if (stage_known[4]) begin
        if (dut.u_order_view.view_q[4].account_order_known) begin
          assert (dut.u_order_view.view_q[4].account_order == serial_order[stage_account[4]]);
        end

        // The read at stage 4 misses a row still in the write-back register
        if (dut.u_ledger.account_order_write_q
            && dut.u_ledger.account_order_index_q == stage_account[4]) begin
          assert (dut.u_order_view.view_q[4].account_order_known);
        end
      end
      if (stage_known[5]) begin
        if (dut.u_order_view.view_q[5].account_order_known) begin
          assert (dut.u_order_view.view_q[5].account_order == serial_order[stage_account[5]]);
        end else begin
          assert (dut.u_ledger.account_order_read[0]
                  == serial_order[stage_account[5]]);
        end
      end
      if (stage_known[6]) begin
        if (dut.u_order_view.view_q[6].account_order_known) begin
          assert (dut.u_order_view.view_q[6].account_order == serial_order[stage_account[6]]);
        end else begin
          assert (dut.u_ledger.account_order_row[0] == serial_order[stage_account[6]]);
        end
      end
      for (int stage = 7; stage <= int'(DEPTH); stage++) begin
        if (stage_known[stage]) begin
          assert (dut.u_order_view.view_q[stage].account_order_known);
          assert (dut.u_order_view.view_q[stage].account_order
                  == serial_order[stage_account[stage]]);
        end
      end

      // Both variants of the slot one ahead at stage 9
      if (stage_known[DEPTH-1]) begin
        if (record_q[DEPTH].ord_active && record_q[DEPTH].order_on
            && record_q[DEPTH].ord_account == record_q[DEPTH-1].ord_account) begin
          if (record_q[DEPTH].order_sell) ahead_reserve.reserved_sell = nwiden(record_q[DEPTH].reserve);
          else ahead_reserve.reserved_buy = nwiden(record_q[DEPTH].reserve);
        end
        if (record_q[DEPTH-1].order_on) begin
          if (record_q[DEPTH-1].order_sell) own_reserve.reserved_sell = nwiden(record_q[DEPTH-1].reserve);
          else own_reserve.reserved_buy = nwiden(record_q[DEPTH-1].reserve);
        end
        for (int one = 0; one < 2; one++) begin
          assert (nsum(dut.u_order_math.buy_sum_q[{accept_one_q, 1'(one)}])
                  == serial_order[stage_account[DEPTH-1]].reserved_buy
                  + (one != 0 ? ahead_reserve.reserved_buy : '0) + own_reserve.reserved_buy);
          assert (nsum(dut.u_order_math.sell_sum_q[{accept_one_q, 1'(one)}])
                  == serial_order[stage_account[DEPTH-1]].reserved_sell
                  + (one != 0 ? ahead_reserve.reserved_sell : '0) + own_reserve.reserved_sell);
        end
      end
    end
  end
`endif

endmodule
