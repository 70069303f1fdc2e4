// Tick size divisibility test

module szp_static_tick
  import szp_pkg::*;
(
    input logic clk,

    // Stage 5
    input logic [PRICE_W-1:0] absolute_price,
    input logic [63:0] tick_odd,
    input logic [5:0] tick_shift,
    input logic [63:0] tick_inverse,
    input logic [63:0] tick_bound,

    // Stage 8
    output logic off_tick
);
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNKS = 4;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned MARGIN_W = WORD_W + 3;

  typedef logic [63:0] word64_t;
  typedef logic signed [MARGIN_W-1:0] margin_t;

  function automatic void compress(input word64_t a, input word64_t b, input word64_t c,
                                   output word64_t sum, output word64_t carry);
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  function automatic margin_t extend(input logic [WORD_W-1:0] value);
    extend = margin_t'({3'b000, value});
  endfunction

  logic [63:0] shifted_s6, inverse_s6;
  logic [63:0] bound_s6, bound_s7;
  logic low_clear_s6, low_clear_s7, low_clear_s8;
  logic enabled_s6, enabled_s7, enabled_s8;
  logic [2*CHUNK_W-1:0] product_s7[CHUNKS][CHUNKS];

  word64_t row[7];
  word64_t sum_a, carry_a, sum_b, carry_b, sum_c, carry_c, sum_d, carry_d, sum_e, carry_e;
  logic [WORD_W:0] low_word;
  margin_t low_margin;
  logic low_fits;

  logic [WORD_W-1:0] sum_high_s8, carry_high_s8, bound_high_s8;
  logic carry_s8, low_fits_s8;
  logic [WORD_W:0] high_word;
  margin_t high_margin;
  logic within_bound;

  // Stage 5: shift out the power of two and check the bits shifted out
  always_ff @(posedge clk) begin
    shifted_s6 <= absolute_price >> tick_shift;
    low_clear_s6 <= (absolute_price & ~({64{1'b1}} << tick_shift)) == 64'd0;
    enabled_s6 <= tick_odd != 64'd0;
    inverse_s6 <= tick_inverse;
    bound_s6 <= tick_bound;
  end

  // Stage 6: partial products of the low half
  always_ff @(posedge clk) begin
    for (int i = 0; i < CHUNKS; i++) begin
      for (int j = 0; j < CHUNKS; j++) begin
        // Products at or above bit 64 drop out of the product word
        if (i + j < CHUNKS) begin
          product_s7[i][j] <= shifted_s6[i*CHUNK_W+:CHUNK_W] * inverse_s6[j*CHUNK_W+:CHUNK_W];
        end else begin
          product_s7[i][j] <= '0;
        end
      end
    end
    bound_s7 <= bound_s6;
    low_clear_s7 <= low_clear_s6;
    enabled_s7 <= enabled_s6;
  end

  // Stage 7: reduce to two words and settle the low half of the compare
  always_comb begin
    row[0] = {product_s7[2][0], product_s7[0][0]};
    row[1] = {product_s7[1][1], 32'd0};
    row[2] = {product_s7[0][2], 32'd0};
    row[3] = {product_s7[3][0][CHUNK_W-1:0], product_s7[1][0], 16'd0};
    row[4] = {product_s7[2][1][CHUNK_W-1:0], product_s7[0][1], 16'd0};
    row[5] = {product_s7[1][2][CHUNK_W-1:0], 48'd0};
    row[6] = {product_s7[0][3][CHUNK_W-1:0], 48'd0};
    compress(row[0], row[1], row[2], sum_a, carry_a);
    compress(row[3], row[4], row[5], sum_b, carry_b);
    compress(sum_a, carry_a, sum_b, sum_c, carry_c);
    compress(sum_c, carry_c, carry_b, sum_d, carry_d);
    compress(sum_d, carry_d, row[6], sum_e, carry_e);

    // The product word is (sum + carry) mod 2^64. The bound is compared
    // against both halves without waiting for the full add.
    low_word = {1'b0, sum_e[WORD_W-1:0]} + {1'b0, carry_e[WORD_W-1:0]};
    low_margin = extend(bound_s7[WORD_W-1:0]) - extend(sum_e[WORD_W-1:0]) -
        extend(carry_e[WORD_W-1:0]);
    if (low_word[WORD_W]) low_fits = low_margin >= -(margin_t'(1) <<< WORD_W);
    else low_fits = low_margin >= 0;
  end

  always_ff @(posedge clk) begin
    sum_high_s8 <= sum_e[63:WORD_W];
    carry_high_s8 <= carry_e[63:WORD_W];
    bound_high_s8 <= bound_s7[63:WORD_W];
    carry_s8 <= low_word[WORD_W];
    low_fits_s8 <= low_fits;
    low_clear_s8 <= low_clear_s7;
    enabled_s8 <= enabled_s7;
  end

  // Stage 8: high half of the compare
  always_comb begin
    high_word = {1'b0, sum_high_s8} + {1'b0, carry_high_s8} + {{WORD_W{1'b0}}, carry_s8};
    high_margin = extend(bound_high_s8) - extend(sum_high_s8) - extend(carry_high_s8) -
        margin_t'(carry_s8);
    if (high_word[WORD_W]) begin
      within_bound = high_margin > -(margin_t'(1) <<< WORD_W)
          || (high_margin == -(margin_t'(1) <<< WORD_W) && low_fits_s8);
    end else begin
      within_bound = high_margin > 0 || (high_margin == 0 && low_fits_s8);
    end
  end

  assign off_tick = enabled_s8 && !(low_clear_s8 && within_bound);
endmodule
