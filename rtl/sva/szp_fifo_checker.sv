// FIFO checks

module szp_fifo_checker #(
    parameter int unsigned DEPTH = 16,
    parameter bit USE_RAM = 1'b0,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst,
    input logic               push,
    input logic               full,
    input logic               pop,
    input logic               empty,
    input logic [COUNT_W-1:0] count
);

  // Check only once a reset has been seen
  bit reset_seen;
  always_ff @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
    end
  end

  // Check the user's handshake
  assert property (@(posedge clk) reset_seen && !rst && push |-> !full)
  else $error("szp_fifo: push while full");

  assert property (@(posedge clk) reset_seen && !rst && pop |-> !empty)
  else $error("szp_fifo: pop while empty");

  // Check occupancy against push and pop
  int next_count;
  assign next_count = int'(count) + int'(push) - int'(pop);

  assert property (@(posedge clk) reset_seen && !rst |=> int'(count) == $past(next_count))
  else $error("szp_fifo: count %0d does not follow push and pop", count);

  assert property (@(posedge clk) rst |=> count == '0 && empty && !full)
  else $error("szp_fifo: not empty after reset");

  assert property (@(posedge clk) reset_seen |-> full == (int'(count) == DEPTH))
  else $error("szp_fifo: full flag disagrees with count %0d", count);

  // The count field can hold values past DEPTH unless DEPTH is 2^n - 1
  if ((2 ** COUNT_W) - 1 > DEPTH) begin : g_range
    assert property (@(posedge clk) reset_seen |-> int'(count) <= DEPTH)
    else $error("szp_fifo: count %0d past the depth", count);
  end

  if (USE_RAM) begin : g_ram
    assert property (@(posedge clk) reset_seen && count == '0 |-> empty)
    else $error("szp_fifo: entry shown while count is zero");
  end else begin : g_flop
    assert property (@(posedge clk) reset_seen |-> empty == (count == '0))
    else $error("szp_fifo: empty flag disagrees with count %0d", count);
  end

endmodule
