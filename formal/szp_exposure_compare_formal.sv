// Exposure limit compare formal harness

module szp_exposure_compare_formal
  import szp_pkg::*;
  import szp_exposure_pkg::*;
(
    input logic clk,

    // Order
    input logic sell,
    input logic order_on,
    input logic [NOTIONAL_W-1:0] reserve,

    // Ledger, indexed by side (0 buy, 1 sell)
    input notional_t reserved[2],
    input notional_t released[2],
    input notional_t net,
    input notional_t gross,

    // Reservation and release of the slot one ahead and release of this slot's report
    input logic [1:0] one_reserve_on,
    input logic [NOTIONAL_W-1:0] one_reserve[2],
    input logic [1:0] one_release_on,
    input logic [NOTIONAL_W-1:0] one_release[2],
    input logic [1:0] own_release_on,
    input logic [NOTIONAL_W-1:0] own_release[2],

    // Fills of the slot one ahead and of this slot's report
    input logic one_fill_on,
    input logic one_fill_sell,
    input logic [NOTIONAL_W-1:0] one_fill,
    input logic own_fill_on,
    input logic own_fill_sell,
    input logic [NOTIONAL_W-1:0] own_fill,

    // Entry net notional before and after each report
    input logic one_after_on,
    input notional_t one_net_after,
    input logic one_before_on,
    input notional_t one_net_before,
    input logic own_before_on,
    input notional_t own_net_before,
    input logic own_after_on,
    input notional_t own_net_after,

    // Account limits
    input logic [NOTIONAL_W-1:0] open_buy,
    input logic [NOTIONAL_W-1:0] open_sell,
    input logic [NOTIONAL_W-1:0] net_long,
    input logic [NOTIONAL_W-1:0] net_short,
    input logic [NOTIONAL_W-1:0] gross_limit,

    // Building blocks alone
    input wide_t row_a,
    input wide_t row_b,
    input wide_t row_c,
    input logic row_carry,
    input woperand_t operand[NOTIONAL_TERMS],
    input wcsa_t reduced
);
  localparam int unsigned BUY = 0;
  localparam int unsigned SELL = 1;
  localparam int unsigned EXACT_W = 128;

  typedef logic signed [EXACT_W-1:0] exact_t;

  localparam exact_t ONE = exact_t'(1);
  localparam exact_t OPEN_BOUND = (ONE <<< LEDGER_NOTIONAL_W) - (ONE <<< NOTIONAL_W);
  localparam exact_t NET_HIGH = (ONE <<< (LEDGER_NOTIONAL_W - 1)) - ONE;
  localparam exact_t NET_LOW = -(ONE <<< (LEDGER_NOTIONAL_W - 1));
  localparam exact_t COMPARE_HIGH = (ONE <<< (COMPARE_W - 1)) - ONE;
  localparam exact_t COMPARE_LOW = -(ONE <<< (COMPARE_W - 1));

  // Read the inputs as integers
  function automatic exact_t whole(input notional_t value);
    whole = $signed({{(EXACT_W - LEDGER_NOTIONAL_W) {1'b0}}, value});
  endfunction

  function automatic exact_t signed_whole(input notional_t value);
    signed_whole = $signed({{(EXACT_W - LEDGER_NOTIONAL_W) {value[LEDGER_NOTIONAL_W-1]}}, value});
  endfunction

  function automatic exact_t amount(input logic on, input logic [NOTIONAL_W-1:0] value);
    amount = on ? $signed({{(EXACT_W - NOTIONAL_W) {1'b0}}, value}) : '0;
  endfunction

  function automatic exact_t signed_amount(input logic on, input logic negative,
                                           input logic [NOTIONAL_W-1:0] value);
    signed_amount = negative ? -amount(on, value) : amount(on, value);
  endfunction

  function automatic exact_t magnitude(input logic on, input notional_t value);
    magnitude = signed_whole(value);
    if (magnitude < 0) magnitude = -magnitude;
    if (!on) magnitude = '0;
  endfunction

  // Take the open notional as the difference of the totals modulo 2^104
  function automatic exact_t open_notional(input notional_t reserved_total,
                                           input notional_t released_total);
    open_notional = whole(reserved_total) - whole(released_total);
    if (open_notional < 0) open_notional = open_notional + (ONE <<< LEDGER_NOTIONAL_W);
  endfunction

  // Add an operand's carry-in
  function automatic wide_t operand_value(input woperand_t value);
    operand_value = value.bits + wide_t'(value.carry);
  endfunction

  // Slots of one reduction and of the operand accumulated after it
  localparam int unsigned SLOTS = NOTIONAL_TERMS + 1;

  // Add the terms of a check
  function automatic exact_t term_sum(input exact_t reference[SLOTS]);
    term_sum = '0;
    for (int i = 0; i < SLOTS; i++) term_sum = term_sum + reference[i];
  endfunction

  // Match every operand to its term modulo 2^COMPARE_W and keep the sum within the compare
  function automatic logic agrees(input woperand_t terms[SLOTS], input exact_t reference[SLOTS]);
    agrees = term_sum(reference) >= COMPARE_LOW && term_sum(reference) <= COMPARE_HIGH;
    for (int i = 0; i < SLOTS; i++) begin
      agrees = agrees && operand_value(terms[i]) == wide_t'(reference[i]);
    end
  endfunction

  // Test NET after the fills for the end a buy or a sell order looks for
  function automatic logic end_reached(input logic sell_side, input notional_t value,
                                       input logic first_on, input logic first_sell,
                                       input logic [NOTIONAL_W-1:0] first,
                                       input logic second_on, input logic second_sell,
                                       input logic [NOTIONAL_W-1:0] second);
    exact_t after;
    after = signed_whole(value) + signed_amount(first_on, first_sell, first)
        + signed_amount(second_on, second_sell, second);
    end_reached = sell_side ? after >= NET_HIGH : after <= NET_LOW;
  endfunction

  // Keep the open notional of each side within its bound. The wrap test still holds at
  // 2^104 - 2^96 itself, so the wrap task takes that value in and the edge task the next one.
  exact_t open_exact[2];

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      open_exact[s] = open_notional(reserved[s], released[s]);
`ifdef WRAP_EDGE
      assume (open_exact[s] == OPEN_BOUND + ONE);
`elsif CHECK_WRAP
      assume (open_exact[s] <= OPEN_BOUND);
`else
      assume (open_exact[s] < OPEN_BOUND);
`endif
    end
  end

  // Form the open notional from the totals
  wide_t open_formed[2];

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      open_formed[s] = operand_value(wunsigned(1'b1, 1'b0, reserved[s]))
          + operand_value(wreleased(released[s], open_wrapped(reserved[s], released[s])));
`ifdef CHECK_WRAP
      assert (open_formed[s] == wide_t'(open_exact[s]));
`endif
`ifdef WRAP_EDGE
      cover (open_formed[s] != wide_t'(open_exact[s]));
`endif
    end
  end

  // Form the operands of each side as the order lane does, with their terms
  woperand_t side_terms[2][5];
  exact_t side_reference[2][5];

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      side_terms[s][0] = wunsigned(1'b1, 1'b0, reserved[s]);
      side_terms[s][1] = wsigned(noperand(one_reserve_on[s], 1'b0, nwiden(one_reserve[s])));
      side_terms[s][2] = wreleased(released[s], open_wrapped(reserved[s], released[s]));
      side_terms[s][3] = wsigned(noperand(one_release_on[s], 1'b1, nwiden(one_release[s])));
      side_terms[s][4] = wsigned(noperand(own_release_on[s], 1'b1, nwiden(own_release[s])));
      side_reference[s][0] = whole(reserved[s]);
      side_reference[s][1] = amount(one_reserve_on[s], one_reserve[s]);
      side_reference[s][2] = open_exact[s] - whole(reserved[s]);
      side_reference[s][3] = -amount(one_release_on[s], one_release[s]);
      side_reference[s][4] = -amount(own_release_on[s], own_release[s]);
    end
  end

  // Place the specification's terms in the lane's slots
  always_comb begin
    woperand_t terms[SLOTS];
    exact_t reference[SLOTS];

    terms = '{default: '0};
    reference = '{default: '0};
    for (int i = 0; i < 5; i++) begin
      terms[i] = side_terms[sell][i];
      reference[i] = side_reference[sell][i];
    end
    terms[5] = wsigned(noperand(order_on, 1'b0, nwiden(reserve)));
    reference[5] = amount(order_on, reserve);

    // Check the open limit
    terms[6] = wsigned(noperand(1'b1, 1'b1, nwiden(sell ? open_sell : open_buy)));
    reference[6] = -amount(1'b1, sell ? open_sell : open_buy);
`ifdef CHECK_OPEN
    assert (agrees(terms, reference));
`endif

    // Check the net limit, with NET and the fills negated for a sell
    terms[6] = wsigned(noperand(1'b1, 1'b1, nwiden(sell ? net_short : net_long)));
    terms[7] = wsigned(noperand(1'b1, sell, net));
    terms[8] = wsigned(noperand(one_fill_on, one_fill_sell ^ sell, nwiden(one_fill)));
    terms[9] = wsigned(noperand(own_fill_on, own_fill_sell ^ sell, nwiden(own_fill)));
    reference[6] = -amount(1'b1, sell ? net_short : net_long);
    reference[7] = sell ? -signed_whole(net) : signed_whole(net);
    reference[8] = signed_amount(one_fill_on, one_fill_sell ^ sell, one_fill);
    reference[9] = signed_amount(own_fill_on, own_fill_sell ^ sell, own_fill);
`ifdef CHECK_NET
    assert (agrees(terms, reference));
`endif

    // Test NET for the end away from the order's own limit, without and with this slot's fill
    terms = '{default: '0};
    reference = '{default: '0};
    terms[0] = wsigned(noperand(1'b1, !sell, net));
    terms[1] = wsigned(noperand(one_fill_on, one_fill_sell ^ !sell, nwiden(one_fill)));
    terms[2] = wsigned(noperand(1'b1, 1'b1, sell ? NET_MAX - 1'b1 : NET_MAX));
    reference[0] = sell ? signed_whole(net) : -signed_whole(net);
    reference[1] = signed_amount(one_fill_on, one_fill_sell ^ !sell, one_fill);
    reference[2] = sell ? ONE - NET_HIGH : -NET_HIGH;
`ifdef CHECK_NET
    assert (agrees(terms, reference));
`endif
`ifdef CHECK_NET_ENDS
    assert ((term_sum(reference) > 0)
        == end_reached(sell, net, one_fill_on, one_fill_sell, one_fill, 1'b0, 1'b0, '0));
`endif
    terms[3] = wsigned(noperand(own_fill_on, own_fill_sell ^ !sell, nwiden(own_fill)));
    reference[3] = signed_amount(own_fill_on, own_fill_sell ^ !sell, own_fill);
`ifdef CHECK_NET
    assert (agrees(terms, reference));
`endif
`ifdef CHECK_NET_ENDS
    assert ((term_sum(reference) > 0) == end_reached(sell, net, one_fill_on, one_fill_sell,
                                                    one_fill, own_fill_on, own_fill_sell,
                                                    own_fill));
`endif

    // Check the gross limit, without and with the entry after this slot's report
    terms = '{default: '0};
    reference = '{default: '0};
    for (int i = 0; i < 5; i++) begin
      terms[i] = side_terms[BUY][i];
      terms[5+i] = side_terms[SELL][i];
      reference[i] = side_reference[BUY][i];
      reference[5+i] = side_reference[SELL][i];
    end
    terms[10] = wunsigned(1'b1, 1'b0, gross);
    terms[11] = wsigned(gate_operand(one_after_on, abs_operand(one_net_after)));
    terms[12] = wsigned(gate_operand(one_before_on, negative_abs_operand(one_net_before)));
    terms[13] = wsigned(gate_operand(own_before_on, negative_abs_operand(own_net_before)));
    terms[14] = wsigned(noperand(order_on, 1'b0, nwiden(reserve)));
    terms[15] = wsigned(noperand(1'b1, 1'b1, nwiden(gross_limit)));
    reference[10] = whole(gross);
    reference[11] = magnitude(one_after_on, one_net_after);
    reference[12] = -magnitude(one_before_on, one_net_before);
    reference[13] = -magnitude(own_before_on, own_net_before);
    reference[14] = amount(order_on, reserve);
    reference[15] = -amount(1'b1, gross_limit);
`ifdef CHECK_GROSS
    assert (agrees(terms, reference));
`endif
    terms[16] = wsigned(gate_operand(own_after_on, abs_operand(own_net_after)));
    reference[16] = magnitude(own_after_on, own_net_after);
`ifdef CHECK_GROSS
    assert (agrees(terms, reference));
`endif
  end

  // Check one 3:2 step, its carry-in taken in bit 0 of its carry
  always_comb begin
    wcsa_t step;
    wcsa_t accumulated;
    step = wcompress(row_a, row_b, row_c, row_carry);
    accumulated = waccumulate('{sum: row_a, carry: row_b}, '{bits: row_c, carry: row_carry});
`ifdef CHECK_STEP
    assert (step.sum + step.carry == row_a + row_b + row_c + wide_t'(row_carry));
    assert (accumulated.sum + accumulated.carry == row_a + row_b + row_c + wide_t'(row_carry));
`endif
  end

  // Count every operand of the queue once, one operand nonzero at a time
  always_comb begin
    logic [NOTIONAL_TERMS-1:0] nonzero;
    wcsa_t result;
    wide_t sum;
    sum = '0;
    for (int i = 0; i < NOTIONAL_TERMS; i++) begin
      nonzero[i] = operand[i] != '0;
      sum = sum + operand_value(operand[i]);
    end
    result = wreduce(operand);
`ifdef CHECK_REDUCE
    assume ($countones(nonzero) <= 1);
    assert (result.sum + result.carry == sum);
`endif
  end

  // Register the flags at stage 8 and take the sign at stage 9
  logic started = 1'b0;
  wflags_t flags_q;
  logic positive_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    flags_q <= wflags(reduced);
    positive_q <= $signed(reduced.sum + reduced.carry) > 0;
  end

  always_comb begin
`ifdef CHECK_SIGN
    if (started) assert (wpositive(flags_q) == positive_q);
`endif
  end

endmodule
