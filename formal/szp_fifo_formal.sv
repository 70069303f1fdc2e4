// FIFO formal harness

module szp_fifo_formal #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 4,
    parameter bit USE_RAM = 1'b0,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst,
    input logic               push,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop,
    input logic [COUNT_W-1:0] almost_full_level,
    input logic               pick
);

  // Longest run of empty with entries held, counting the read from the RAM
  localparam int unsigned HIDDEN_LIMIT = USE_RAM ? 1 : 0;

  logic               full;
  logic [  WIDTH-1:0] pop_data;
  logic               empty;
  logic [COUNT_W-1:0] count;
  logic               almost_full;

  szp_fifo #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .USE_RAM(USE_RAM)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .push             (push),
      .push_data        (push_data),
      .full             (full),
      .pop              (pop),
      .pop_data         (pop_data),
      .empty            (empty),
      .count            (count),
      .almost_full_level(almost_full_level),
      .almost_full      (almost_full)
  );

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // Transfers seen at the ports
  logic accept;
  logic leave;
  assign accept = push && !full && !rst;
  assign leave  = pop && !empty && !rst;

  // Shadow occupancy
  logic [COUNT_W:0] occupancy;
  always_ff @(posedge clk) begin
    if (rst) begin
      occupancy <= '0;
    end else begin
      occupancy <= occupancy + (COUNT_W + 1)'(accept) - (COUNT_W + 1)'(leave);
    end
  end

  // Count cycles that show empty while entries are held
  logic       hidden;
  logic [1:0] hidden_run;
  assign hidden = empty && count != '0;

  always_ff @(posedge clk) begin
    if (rst || !hidden) begin
      hidden_run <= '0;
    end else if (hidden_run != 2'd3) begin
      hidden_run <= hidden_run + 1'b1;
    end
  end

  // Track one entry, picked freely among the accepted ones
  localparam logic [1:0] TRACK_IDLE = 2'd0;
  localparam logic [1:0] TRACK_HELD = 2'd1;
  localparam logic [1:0] TRACK_DONE = 2'd2;

  logic [        1:0] track_state;
  logic [  WIDTH-1:0] track_data;
  logic [COUNT_W-1:0] track_ahead;

  always_ff @(posedge clk) begin
    if (rst) begin
      track_state <= TRACK_IDLE;
      track_data  <= '0;
      track_ahead <= '0;
    end else begin
      case (track_state)
        TRACK_IDLE: begin
          if (accept && pick) begin
            track_state <= TRACK_HELD;
            track_data  <= push_data;
            track_ahead <= count - COUNT_W'(leave);
          end
        end
        TRACK_HELD: begin
          if (leave) begin
            if (track_ahead == '0) begin
              track_state <= TRACK_DONE;
            end else begin
              track_ahead <= track_ahead - 1'b1;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // Properties
  always_comb begin
    if (started && !rst) begin
      assert (occupancy <= (COUNT_W + 1)'(DEPTH));
      assert ((COUNT_W + 1)'(count) == occupancy);
      assert (full == (32'(count) == DEPTH));
      assert (almost_full == (count >= almost_full_level));
      assert (!(count == '0) || empty);
      assert (!hidden || 32'(hidden_run) < HIDDEN_LIMIT);
      assert (track_state != TRACK_HELD || track_ahead < count);
      if (track_state == TRACK_HELD && track_ahead == '0 && !empty) begin
        assert (pop_data == track_data);
      end
    end
  end

  // Reset values
  logic was_reset;
  always_ff @(posedge clk) was_reset <= rst;

  always_comb begin
    if (started && was_reset && !rst) begin
      assert (count == '0);
      assert (empty);
      assert (!full);
    end
  end

endmodule
