// Positions net notional ahead of an execution report

module szp_exposure_net
  import szp_pkg::*;
  import szp_exposure_pkg::*;
(
    input logic clk,

    // Stage 6: base value and the fills of the four slots ahead (index 0 is one ahead)
    input notional_t       base,
    input logic      [3:0] fill_on,
    input logic      [3:0] fill_sell,
    input notional_t [3:0] fill,
    input logic            own_fill_on,
    input logic            own_fill_sell,
    input notional_t       own_fill,
    input logic            zeroed_four,

    // Stage 7
    input logic zeroed_three,

    // Stage 8, one ahead zeroed per accept of the slot two ahead
    input logic       zeroed_two,
    input logic [1:0] zeroed_one,

    // Stage 8: ends as left by the slot one ahead, the slot at L and the view behind them
    input logic  one_pair,
    input ends_t one_ends,
    input logic  two_pair,
    input ends_t two_ends,
    input ends_t view_ends,

    output notional_t [1:0] net_before,
    output notional_t [1:0] net_after,
    output ends_t     [1:0] after_ends
);
  // Candidates by the nearest slot ahead that zeroed the entry
  typedef enum logic [2:0] {
    CAND_FAR,
    CAND_THREE,
    CAND_TWO,
    CAND_FAR_FILLED,
    CAND_THREE_FILLED,
    CAND_TWO_FILLED,
    CAND_OWN_FILLED
  } candidate_e;
  localparam int unsigned CANDIDATES = 7;

  ncsa_t sum_q[CANDIDATES];
  notional_t value_q[CANDIDATES];
  ends_t filled_ends_q[CANDIDATES];
  logic zeroed_three_q;

  // Stage 6: carry-save sums
  always_ff @(posedge clk) begin
    noperand_t fills[4];
    noperand_t own;
    noperand_t far[NOTIONAL_TERMS];
    noperand_t three[NOTIONAL_TERMS];
    noperand_t two[NOTIONAL_TERMS];
    for (int j = 0; j < 4; j++) begin
      fills[j] = noperand(fill_on[j] && (j != 3 || !zeroed_four), fill_sell[j], fill[j]);
    end
    own = noperand(own_fill_on, own_fill_sell, own_fill);

    // Gather the fills each candidate starts from
    far = '{default: '0};
    far[0] = noperand(!zeroed_four, 1'b0, base);
    far[1] = fills[3];
    far[2] = fills[2];
    far[3] = fills[1];
    far[4] = fills[0];
    three = '{default: '0};
    three[0] = fills[1];
    three[1] = fills[0];
    two = '{default: '0};
    two[0] = fills[0];

    sum_q[CAND_FAR] <= nreduce(far);
    sum_q[CAND_THREE] <= nreduce(three);
    sum_q[CAND_TWO] <= nreduce(two);

    // Add the fill of the report itself
    far[5] = own;
    three[2] = own;
    two[1] = own;
    sum_q[CAND_FAR_FILLED] <= nreduce(far);
    sum_q[CAND_THREE_FILLED] <= nreduce(three);
    sum_q[CAND_TWO_FILLED] <= nreduce(two);
    sum_q[CAND_OWN_FILLED].sum <= own.bits;
    sum_q[CAND_OWN_FILLED].carry <= notional_t'(own.carry);
  end

  // Stage 7: resolve, and flag the sums that land exactly on an end
  always_ff @(posedge clk) begin
    for (int i = 0; i < CANDIDATES; i++) begin
      value_q[i] <= nsum(sum_q[i]);
      filled_ends_q[i].high <= nmatch(sum_q[i], NET_MAX);
      filled_ends_q[i].low <= nmatch(sum_q[i], NET_MIN);
    end
    zeroed_three_q <= zeroed_three;
  end

  // Stage 8: select by the zeroed flags
  always_comb begin
    notional_t earlier;
    notional_t later;
    ends_t landed;
    ends_t held;
    ends_t crossed;
    if (zeroed_two) begin
      earlier = value_q[CAND_TWO];
      later   = value_q[CAND_TWO_FILLED];
      landed  = filled_ends_q[CAND_TWO_FILLED];
    end else if (zeroed_three_q) begin
      earlier = value_q[CAND_THREE];
      later   = value_q[CAND_THREE_FILLED];
      landed  = filled_ends_q[CAND_THREE_FILLED];
    end else begin
      earlier = value_q[CAND_FAR];
      later   = value_q[CAND_FAR_FILLED];
      landed  = filled_ends_q[CAND_FAR_FILLED];
    end

    // An end reached by a record ahead holds, from the nearest record of the pair
    if (one_pair) begin
      held = one_ends;
    end else if (two_pair) begin
      held = zeroed_two ? '0 : two_ends;
    end else begin
      held = view_ends;
    end

    // Otherwise the sum before the own fill is exact, so a wrap shows in the top bits
    crossed.high = earlier[LEDGER_NOTIONAL_W-1-:2] == 2'b01
        && (later[LEDGER_NOTIONAL_W-1] || landed.high);
    crossed.low = earlier[LEDGER_NOTIONAL_W-1-:2] == 2'b10
        && (!later[LEDGER_NOTIONAL_W-1] || landed.low);

    for (int a = 0; a < 2; a++) begin
      if (zeroed_one[a]) begin
        net_before[a] = '0;
        net_after[a]  = value_q[CAND_OWN_FILLED];
        after_ends[a] = '0;
      end else if (held.high || held.low) begin
        net_before[a] = held.high ? NET_MAX : NET_MIN;
        net_after[a]  = net_before[a];
        after_ends[a] = held;
      end else begin
        net_before[a] = earlier;
        net_after[a]  = crossed.high ? NET_MAX : (crossed.low ? NET_MIN : later);
        after_ends[a] = crossed;
      end
    end
  end

endmodule
