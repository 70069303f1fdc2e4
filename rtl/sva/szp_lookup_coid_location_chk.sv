// Client order ID location table checks

module szp_lookup_coid_location_chk #(
    parameter int unsigned QUEUE_DEPTH = 8,
    parameter int unsigned HELD_LIMIT  = 4
) (
    input logic clk,
    input logic rst,
    input logic delete_request,
    input logic queue_read,
    input logic chain_read,
    input logic queue_push,
    input logic [QUEUE_DEPTH-1:0] queue_valid,
    input logic queue_check,
    input logic queue_pop,
    input logic move_update,
    input logic held_valid
);

  int unsigned held_age;

  // Count the cycles an update has been held
  always_ff @(posedge clk) begin
    if (rst || !held_valid) held_age <= 0;
    else held_age <= held_age + 1;
  end

  // The read port serves one user per cycle
  assert property (@(posedge clk) disable iff (rst)
      32'(delete_request) + 32'(queue_read) + 32'(chain_read) <= 1);

  // Invalidation queue
  assert property (@(posedge clk) disable iff (rst)
      queue_push |-> !(&queue_valid) || (queue_check && queue_pop))
  else $error("szp_lookup_coid_location: invalidation queue overflow");

  assert property (@(posedge clk) disable iff (rst) queue_check |-> |queue_valid);

  // A chain update never finds an earlier one still held
  assert property (@(posedge clk) disable iff (rst) move_update |-> !held_valid)
  else $error("szp_lookup_coid_location: chain update while one is held");

  // Four sessions leave a cycle without an insert at least every fifth cycle
  assert property (@(posedge clk) disable iff (rst) held_valid |-> held_age < HELD_LIMIT)
  else $error("szp_lookup_coid_location: chain update held too long");

endmodule

bind szp_lookup_coid_location szp_lookup_coid_location_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_lookup_coid_location_chk (
    .clk           (clk),
    .rst           (rst),
    .delete_request(delete_request),
    .queue_read    (queue_read),
    .chain_read    (chain_read),
    .queue_push    (queue_push),
    .queue_valid   (queue_valid),
    .queue_check   (queue_check),
    .queue_pop     (queue_pop),
    .move_update   (move_update),
    .held_valid    (held_valid)
);
