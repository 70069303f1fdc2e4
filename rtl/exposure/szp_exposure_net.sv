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

    output notional_t [1:0] net_before,
    output notional_t [1:0] net_after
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

  nsplit_t split_q[CANDIDATES];
  notional_t value_q[CANDIDATES];
  logic zeroed_three_q;

  // Stage 6: split sums
  always_ff @(posedge clk) begin
    nsplit_t far;
    nsplit_t three;
    nsplit_t two;
    far   = NZERO;
    far   = nplus(far, !zeroed_four, base);
    far   = nsigned(far, !zeroed_four && fill_on[3], fill_sell[3], fill[3]);
    three = NZERO;
    three = nsigned(three, fill_on[1], fill_sell[1], fill[1]);
    three = nsigned(three, fill_on[0], fill_sell[0], fill[0]);
    two   = NZERO;
    two   = nsigned(two, fill_on[0], fill_sell[0], fill[0]);
    far   = nsigned(far, fill_on[2], fill_sell[2], fill[2]);
    far   = nadd(far, three);

    split_q[CAND_FAR] <= far;
    split_q[CAND_THREE] <= three;
    split_q[CAND_TWO] <= two;
    split_q[CAND_FAR_FILLED] <= nsigned(far, own_fill_on, own_fill_sell, own_fill);
    split_q[CAND_THREE_FILLED] <= nsigned(three, own_fill_on, own_fill_sell, own_fill);
    split_q[CAND_TWO_FILLED] <= nsigned(two, own_fill_on, own_fill_sell, own_fill);
    split_q[CAND_OWN_FILLED] <= nsigned(NZERO, own_fill_on, own_fill_sell, own_fill);
  end

  // Stage 7: resolve
  always_ff @(posedge clk) begin
    for (int i = 0; i < CANDIDATES; i++) begin
      value_q[i] <= nresolve(split_q[i]);
    end
    zeroed_three_q <= zeroed_three;
  end

  // Stage 8: select by the zeroed flags
  always_comb begin
    notional_t earlier;
    notional_t later;
    if (zeroed_two) begin
      earlier = value_q[CAND_TWO];
      later   = value_q[CAND_TWO_FILLED];
    end else if (zeroed_three_q) begin
      earlier = value_q[CAND_THREE];
      later   = value_q[CAND_THREE_FILLED];
    end else begin
      earlier = value_q[CAND_FAR];
      later   = value_q[CAND_FAR_FILLED];
    end
    for (int a = 0; a < 2; a++) begin
      net_before[a] = zeroed_one[a] ? '0 : earlier;
      net_after[a]  = zeroed_one[a] ? value_q[CAND_OWN_FILLED] : later;
    end
  end

endmodule
