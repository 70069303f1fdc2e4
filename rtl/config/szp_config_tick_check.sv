// Tick constant consistency check

module szp_config_tick_check (
    input logic clk,
    input logic rst,
    input logic start,
    input logic [63:0] tick_odd,
    input logic [63:0] tick_inverse,
    input logic [63:0] tick_bound,
    output logic done,
    output logic consistent
);
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned COLUMN_W = 2 * CHUNK_W + 4;
  localparam int unsigned HALF_W = 32;

  typedef enum logic [2:0] {
    IDLE,
    MULTIPLY,
    ACCUMULATE,
    INVERSE_RESULT,
    BOUND_RESULT
  } state_e;

  state_e state;
  logic bound_pass;
  logic [2:0] column;
  logic [1:0] term;
  logic [2:0] last_column;
  logic [1:0] last_term;
  logic [1:0] other_term;
  logic [63:0] left;
  logic [63:0] right;
  logic [2*CHUNK_W-1:0] product;
  logic [COLUMN_W-1:0] column_sum;
  logic [COLUMN_W-1:0] accumulator;
  logic [127:0] result;
  logic inverse_ok;
  logic [63:0] headroom;
  logic odd_exceeds;

  // Terms of a column: i + j == column with both chunks in range
  assign last_term = (column > 3'd3) ? 2'd3 : 2'(column);
  assign other_term = 2'(column - 3'(term));
  assign last_column = bound_pass ? 3'd6 : 3'd3;

  // First pass multiplies odd by inverse (low half), second bound by odd (full)
  assign left = bound_pass ? tick_bound : tick_odd;
  assign right = bound_pass ? tick_odd : tick_inverse;
  assign column_sum = accumulator + COLUMN_W'(product);

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= IDLE;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        IDLE: begin
          if (start) begin
            state <= MULTIPLY;
            bound_pass <= 1'b0;
            column <= '0;
            term <= '0;
            accumulator <= '0;
          end
        end
        MULTIPLY: begin
          product <= left[term*CHUNK_W+:CHUNK_W] * right[other_term*CHUNK_W+:CHUNK_W];
          state   <= ACCUMULATE;
        end
        ACCUMULATE: begin
          state <= MULTIPLY;
          if (term == last_term) begin
            result[column*CHUNK_W+:CHUNK_W] <= column_sum[CHUNK_W-1:0];
            accumulator <= column_sum >> CHUNK_W;
            column <= column + 1'b1;
            term <= (column + 3'd1 > 3'd3) ? 2'(column + 3'd1 - 3'd3) : 2'd0;
            if (column == last_column) begin
              state <= bound_pass ? BOUND_RESULT : INVERSE_RESULT;
              if (bound_pass) result[127-:CHUNK_W] <= column_sum[2*CHUNK_W-1:CHUNK_W];
            end
          end else begin
            accumulator <= column_sum;
            term <= term + 1'b1;
          end
        end
        INVERSE_RESULT: begin
          inverse_ok <= result[63:0] == 64'd1;
          bound_pass <= 1'b1;
          column <= '0;
          term <= '0;
          accumulator <= '0;
          state <= MULTIPLY;
        end
        BOUND_RESULT: begin
          consistent <= tick_odd[0] && inverse_ok && result[127:64] == 64'd0 && odd_exceeds;
          done <= 1'b1;
          state <= IDLE;
        end
        default: state <= IDLE;
      endcase
    end
  end

  // (bound + 1) * odd > 2^64 - 1 exactly when odd > ~(bound * odd)
  assign headroom = ~result[63:0];
  assign odd_exceeds = tick_odd[63:HALF_W] > headroom[63:HALF_W]
      || (tick_odd[63:HALF_W] == headroom[63:HALF_W] && tick_odd[HALF_W-1:0] > headroom[HALF_W-1:0]);
endmodule
