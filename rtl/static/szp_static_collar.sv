// Price collar against the reference price

module szp_static_collar
  import szp_pkg::*;
(
    input logic clk,

    // Stage 4
    input logic [PRICE_W-1:0] price,
    input logic [PRICE_W-1:0] reference_price,

    // Stage 5
    input logic [15:0] collar_bps,

    // Stage 8
    output logic outside
);
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNKS = PRICE_W / CHUNK_W;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned MARGIN_W = 82;
  localparam int unsigned TOP_W = MARGIN_W - 2 * WORD_W;
  localparam logic [CHUNK_W-1:0] BASIS_POINTS = 16'd10000;

  typedef logic [MARGIN_W-1:0] margin_t;

  function automatic void compress(input margin_t a, input margin_t b, input margin_t c,
                                   output margin_t sum, output margin_t carry);
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  logic [WORD_W:0] up_low, down_low, negate_low;
  logic [WORD_W-1:0] up_low_s5, down_low_s5, negate_low_s5;
  logic up_borrow_s5, down_borrow_s5, negate_carry_s5;
  logic [WORD_W-1:0] price_high_s5, reference_high_s5, reference_low_s5;

  logic [WORD_W:0] up_high;
  logic [WORD_W-1:0] down_high;
  logic [WORD_W-1:0] negate_high;
  logic [PRICE_W:0] up_s6;
  logic [PRICE_W-1:0] down_s6;
  logic [PRICE_W-1:0] reference_magnitude_s6;
  logic [15:0] bps_s6;

  logic [PRICE_W-1:0] distance;
  logic [2*CHUNK_W-1:0] distance_product_s7[CHUNKS];
  logic [2*CHUNK_W-1:0] reference_product_s7[CHUNKS];

  margin_t row[4];
  margin_t sum_a, carry_a, sum_b, carry_b;
  logic [WORD_W:0] low_word;
  logic carry_s8;
  logic [MARGIN_W-1:WORD_W] sum_s8, carry_vector_s8;
  logic [WORD_W:0] middle_word;
  logic [TOP_W-1:0] top_word, top_word_plus;

  // Stage 4: low words of price - reference, reference - price and -reference
  always_comb begin
    up_low = {1'b0, price[WORD_W-1:0]} - {1'b0, reference_price[WORD_W-1:0]};
    down_low = {1'b0, reference_price[WORD_W-1:0]} - {1'b0, price[WORD_W-1:0]};
    negate_low = {1'b0, ~reference_price[WORD_W-1:0]} + 33'd1;
  end

  always_ff @(posedge clk) begin
    up_low_s5 <= up_low[WORD_W-1:0];
    down_low_s5 <= down_low[WORD_W-1:0];
    negate_low_s5 <= negate_low[WORD_W-1:0];
    up_borrow_s5 <= up_low[WORD_W];
    down_borrow_s5 <= down_low[WORD_W];
    negate_carry_s5 <= negate_low[WORD_W];
    price_high_s5 <= price[PRICE_W-1:WORD_W];
    reference_high_s5 <= reference_price[PRICE_W-1:WORD_W];
    reference_low_s5 <= reference_price[WORD_W-1:0];
  end

  // Stage 5: high words, and the reference magnitude
  always_comb begin
    up_high = {price_high_s5[WORD_W-1], price_high_s5}
        - {reference_high_s5[WORD_W-1], reference_high_s5} - {{WORD_W{1'b0}}, up_borrow_s5};
    down_high = reference_high_s5 - price_high_s5 - {{(WORD_W - 1) {1'b0}}, down_borrow_s5};
    negate_high = ~reference_high_s5 + {{(WORD_W - 1) {1'b0}}, negate_carry_s5};
  end

  always_ff @(posedge clk) begin
    up_s6 <= {up_high, up_low_s5};
    down_s6 <= {down_high, down_low_s5};
    reference_magnitude_s6 <= reference_high_s5[WORD_W-1] ? {negate_high, negate_low_s5}
        : {reference_high_s5, reference_low_s5};
    bps_s6 <= collar_bps;
  end

  // Stage 6: |price - reference| times 10000 and |reference| times the collar
  assign distance = up_s6[PRICE_W] ? down_s6 : up_s6[PRICE_W-1:0];

  always_ff @(posedge clk) begin
    for (int i = 0; i < CHUNKS; i++) begin
      distance_product_s7[i]  <= distance[i*CHUNK_W+:CHUNK_W] * BASIS_POINTS;
      reference_product_s7[i] <= reference_magnitude_s6[i*CHUNK_W+:CHUNK_W] * bps_s6;
    end
  end

  // Stage 7: margin = allowed - distance, reduced to two vectors, low word added
  always_comb begin
    row[0] = margin_t'({reference_product_s7[2], reference_product_s7[0]});
    row[1] = margin_t'({reference_product_s7[3], reference_product_s7[1], 16'd0});
    row[2] = ~margin_t'({distance_product_s7[2], distance_product_s7[0]});
    row[3] = ~margin_t'({distance_product_s7[3], distance_product_s7[1], 16'd0});
    compress(row[0], row[1], row[2], sum_a, carry_a);
    compress(sum_a, carry_a, row[3], sum_b, carry_b);

    // Two's complement of both distance rows needs +2: one in the free
    // carry bit 0 and one as the carry into the low word.
    low_word = {1'b0, sum_b[WORD_W-1:0]} + {1'b0, carry_b[WORD_W-1:0] | 32'd1} + 33'd1;
  end

  always_ff @(posedge clk) begin
    carry_s8 <= low_word[WORD_W];
    sum_s8 <= sum_b[MARGIN_W-1:WORD_W];
    carry_vector_s8 <= carry_b[MARGIN_W-1:WORD_W];
  end

  // Stage 8: sign of the margin, upper part by carry select
  always_comb begin
    middle_word = {1'b0, sum_s8[2*WORD_W-1:WORD_W]} + {1'b0, carry_vector_s8[2*WORD_W-1:WORD_W]}
        + {{WORD_W{1'b0}}, carry_s8};
    top_word = sum_s8[MARGIN_W-1:2*WORD_W] + carry_vector_s8[MARGIN_W-1:2*WORD_W];
    top_word_plus = sum_s8[MARGIN_W-1:2*WORD_W] + carry_vector_s8[MARGIN_W-1:2*WORD_W] + TOP_W'(1);
  end

  assign outside = middle_word[WORD_W] ? top_word_plus[TOP_W-1] : top_word[TOP_W-1];
endmodule
