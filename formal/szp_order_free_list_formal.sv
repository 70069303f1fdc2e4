// Handle free list formal harness

module szp_order_free_list_formal
  import szp_pkg::*;
#(
    parameter int unsigned NUM_HANDLES = 4,
    localparam int unsigned COUNT_W = $clog2(NUM_HANDLES + 1)
) (
    input logic                clk,
    input logic                rst,
    input logic                push,
    input logic [HANDLE_W-1:0] push_handle,
    input logic [   GEN_W-1:0] push_generation,
    input logic                pop,
    input logic                pick
);

  logic                head_valid;
  logic [HANDLE_W-1:0] head_handle;
  logic [   GEN_W-1:0] head_generation;
  logic [ COUNT_W-1:0] available;

  szp_order_free_list #(
      .NUM_HANDLES(NUM_HANDLES)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .push           (push),
      .push_handle    (push_handle),
      .push_generation(push_generation),
      .pop            (pop),
      .head_valid     (head_valid),
      .head_handle    (head_handle),
      .head_generation(head_generation),
      .available      (available)
  );

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // Handles given out and not yet freed
  logic [NUM_HANDLES-1:0] allocated;
  logic [    COUNT_W-1:0] allocated_count;

  always_comb begin
    allocated_count = '0;
    for (int h = 0; h < int'(NUM_HANDLES); h++) begin
      allocated_count = allocated_count + COUNT_W'(allocated[h]);
    end
  end

  // Free only allocated handles, and allocate only from a valid head
  always_comb begin
    if (rst) begin
      assume (!push);
      assume (!pop);
    end else begin
      if (push) assume (32'(push_handle) < NUM_HANDLES && allocated[push_handle]);
      if (pop) assume (head_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      allocated <= '0;
    end else begin
      if (push) allocated[push_handle] <= 1'b0;
      if (pop) allocated[head_handle] <= 1'b1;
    end
  end

  // Track one freed handle and its generation
  logic                track_held;
  logic [HANDLE_W-1:0] track_handle;
  logic [   GEN_W-1:0] track_generation;

  always_ff @(posedge clk) begin
    if (rst) begin
      track_held       <= 1'b0;
      track_handle     <= '0;
      track_generation <= '0;
    end else if (!track_held && push && pick) begin
      track_held       <= 1'b1;
      track_handle     <= push_handle;
      track_generation <= push_generation;
    end else if (track_held && pop && head_handle == track_handle) begin
      track_held <= 1'b0;
    end
  end

  // Properties
  always_comb begin
    if (started && !rst) begin
      assert (32'(available) + 32'(allocated_count) == NUM_HANDLES);
      assert (head_valid == (available != '0));
      if (head_valid) begin
        assert (32'(head_handle) < NUM_HANDLES);
        assert (!allocated[head_handle[$clog2(NUM_HANDLES)-1:0]]);
      end
      if (track_held) begin
        assert (!allocated[track_handle[$clog2(NUM_HANDLES)-1:0]]);
      end
      if (track_held && head_valid && head_handle == track_handle) begin
        assert (head_generation == track_generation);
      end
    end
  end

endmodule
