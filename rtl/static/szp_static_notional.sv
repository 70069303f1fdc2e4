// Order notional against its limit

module szp_static_notional
  import szp_pkg::*;
(
    input logic clk,

    // Stage 3
    input logic [PRICE_W-1:0] absolute_price,
    input logic [  QTY_W-1:0] quantity,

    // Stage 5
    input logic [NOTIONAL_W-1:0] max_notional,

    // Stage 8
    output logic exceeds
);
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned PRICE_CHUNKS = PRICE_W / CHUNK_W;
  localparam int unsigned QTY_CHUNKS = QTY_W / CHUNK_W;
  localparam int unsigned PRODUCT_W = 2 * CHUNK_W;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned WORDS = NOTIONAL_W / WORD_W;

  typedef logic [NOTIONAL_W-1:0] wide_t;

  function automatic void compress(input wide_t a, input wide_t b, input wide_t c,
                                   output wide_t sum, output wide_t carry);
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  logic [PRODUCT_W-1:0] product_s4[PRICE_CHUNKS][QTY_CHUNKS];
  wide_t row[4];
  wide_t sum_a, carry_a, sum_b, carry_b;
  logic [WORD_W:0] low_word;
  logic [WORD_W-1:0] notional_low_s5;
  logic carry_s5;
  logic [NOTIONAL_W-1:WORD_W] sum_s5, carry_vector_s5;
  logic [WORD_W:0] middle_word;
  logic [2*WORD_W-1:0] notional_low_s6;
  logic carry_s6;
  logic [NOTIONAL_W-1:2*WORD_W] sum_s6, carry_vector_s6;
  logic [NOTIONAL_W-1:0] notional_s7;
  logic [NOTIONAL_W-1:0] limit_s6, limit_s7;
  logic [WORDS-1:0] word_greater_s8;
  logic [WORDS-1:1] word_equal_s8;

  // Stage 3: partial products
  always_ff @(posedge clk) begin
    for (int i = 0; i < PRICE_CHUNKS; i++) begin
      for (int j = 0; j < QTY_CHUNKS; j++) begin
        product_s4[i][j] <= absolute_price[i*CHUNK_W+:CHUNK_W] * quantity[j*CHUNK_W+:CHUNK_W];
      end
    end
  end

  // Stage 4: pack products of equal weight parity into rows, reduce, add the low word
  always_comb begin
    row[0] = {product_s4[3][1], product_s4[2][0], product_s4[0][0]};
    row[1] = {32'd0, product_s4[1][1], 32'd0};
    row[2] = {16'd0, product_s4[3][0], product_s4[1][0], 16'd0};
    row[3] = {16'd0, product_s4[2][1], product_s4[0][1], 16'd0};
    compress(row[0], row[1], row[2], sum_a, carry_a);
    compress(sum_a, carry_a, row[3], sum_b, carry_b);
    low_word = {1'b0, sum_b[WORD_W-1:0]} + {1'b0, carry_b[WORD_W-1:0]};
  end

  always_ff @(posedge clk) begin
    notional_low_s5 <= low_word[WORD_W-1:0];
    carry_s5 <= low_word[WORD_W];
    sum_s5 <= sum_b[NOTIONAL_W-1:WORD_W];
    carry_vector_s5 <= carry_b[NOTIONAL_W-1:WORD_W];
  end

  // Stage 5: middle word
  assign middle_word = {1'b0, sum_s5[2*WORD_W-1:WORD_W]}
      + {1'b0, carry_vector_s5[2*WORD_W-1:WORD_W]} + {{WORD_W{1'b0}}, carry_s5};

  always_ff @(posedge clk) begin
    notional_low_s6 <= {middle_word[WORD_W-1:0], notional_low_s5};
    carry_s6 <= middle_word[WORD_W];
    sum_s6 <= sum_s5[NOTIONAL_W-1:2*WORD_W];
    carry_vector_s6 <= carry_vector_s5[NOTIONAL_W-1:2*WORD_W];
    limit_s6 <= max_notional;
  end

  // Stage 6: high word; the product is below 2^95, so no carry leaves it
  always_ff @(posedge clk) begin
    notional_s7 <= {sum_s6 + carry_vector_s6 + {{(WORD_W - 1) {1'b0}}, carry_s6}, notional_low_s6};
    limit_s7 <= limit_s6;
  end

  // Stage 7: compare word by word
  always_ff @(posedge clk) begin
    for (int w = 0; w < WORDS; w++) begin
      word_greater_s8[w] <= notional_s7[w*WORD_W+:WORD_W] > limit_s7[w*WORD_W+:WORD_W];
    end
    for (int w = 1; w < WORDS; w++) begin
      word_equal_s8[w] <= notional_s7[w*WORD_W+:WORD_W] == limit_s7[w*WORD_W+:WORD_W];
    end
  end

  // Stage 8: combine the words
  assign exceeds = word_greater_s8[2]
      || (word_equal_s8[2] && (word_greater_s8[1] || (word_equal_s8[1] && word_greater_s8[0])));
endmodule
