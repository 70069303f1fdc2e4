// Positions index free list formal harness

module szp_lookup_freelist_formal
  import szp_pkg::*;
#(
    parameter int unsigned NUM_HANDLES = 4,
    localparam int unsigned ROWS = NUM_HANDLES / 2,
    localparam int unsigned ROW_W = $clog2(ROWS),
    localparam int unsigned COUNT_W = $clog2(NUM_HANDLES + 1),
    localparam int unsigned INDEX_W = $clog2(NUM_HANDLES)
) (
    input logic clk,
    input logic rst,
    input logic pop_first,
    input logic pop_second,
    input logic push_valid,
    input logic [AI_INDEX_W-1:0] push_index
);
  localparam int unsigned WAIT_LIMIT = 3;

  logic init_valid;
  logic [ROW_W-1:0] init_row;
  logic [1:0][AI_INDEX_W-1:0] head;
  logic [1:0] head_valid;
  logic [COUNT_W-1:0] count;

  szp_lookup_freelist #(
      .NUM_HANDLES(NUM_HANDLES)
  ) dut (
      .clk       (clk),
      .rst       (rst),
      .init_valid(init_valid),
      .init_row  (init_row),
      .head      (head),
      .head_valid(head_valid),
      .pop_first (pop_first),
      .pop_second(pop_second),
      .push_valid(push_valid),
      .push_index(push_index),
      .count     (count)
  );

  // Start in reset, and reset only there
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // Sweep every row once after reset, as the positions table does
  logic [ROW_W:0] sweep;
  assign init_valid = !rst && sweep < (ROW_W + 1)'(ROWS);
  assign init_row = sweep[ROW_W-1:0];

  always_ff @(posedge clk) begin
    if (rst) sweep <= '0;
    else if (init_valid) sweep <= sweep + 1'b1;
  end

  // Indices given out and not yet returned
  logic [NUM_HANDLES-1:0] allocated;
  logic [COUNT_W-1:0] allocated_count;
  logic [1:0] take;
  logic [1:0][AI_INDEX_W-1:0] taken;

  always_comb begin
    allocated_count = '0;
    for (int i = 0; i < int'(NUM_HANDLES); i++) begin
      allocated_count = allocated_count + COUNT_W'(allocated[i]);
    end

    // The first pop takes head 0, and a second pop takes the next head
    take = '0;
    taken = head;
    if (pop_first && pop_second) begin
      take = 2'b11;
    end else if (pop_first || pop_second) begin
      take = 2'b01;
    end
  end

  // Pop only valid heads and return only indices given out, after the sweep
  always_comb begin
    assume (rst == !started);
    if (rst || init_valid) begin
      assume (!pop_first && !pop_second && !push_valid);
    end else begin
      if (take[0]) assume (head_valid[0]);
      if (take[1]) assume (head_valid[1]);
      if (push_valid) begin
        assume (32'(push_index) < NUM_HANDLES);
        assume (allocated[INDEX_W'(push_index)]);
        for (int t = 0; t < 2; t++) begin
          if (take[t]) assume (taken[t] != push_index);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      allocated <= '0;
    end else begin
      if (push_valid) allocated[INDEX_W'(push_index)] <= 1'b0;
      for (int t = 0; t < 2; t++) begin
        if (take[t]) allocated[INDEX_W'(taken[t])] <= 1'b1;
      end
    end
  end

  // Cycles with free indices counted and none offered
  logic [1:0] waiting;
  always_ff @(posedge clk) begin
    if (rst || init_valid || head_valid[0] || count == '0) waiting <= '0;
    else if (waiting != '1) waiting <= waiting + 1'b1;
  end

  // Properties
  always_comb begin
    if (started && !rst && !init_valid) begin
      assert (32'(count) + 32'(allocated_count) == NUM_HANDLES);
      assert (32'(waiting) < WAIT_LIMIT);
      for (int t = 0; t < 2; t++) begin
        if (head_valid[t]) begin
          assert (32'(head[t]) < NUM_HANDLES);
          assert (!allocated[INDEX_W'(head[t])]);
        end
      end
      if (head_valid[1]) begin
        assert (head_valid[0]);
        assert (head[1] != head[0]);
        assert (count >= COUNT_W'(2));
      end
      if (head_valid[0]) assert (count != '0);
    end
  end

endmodule
