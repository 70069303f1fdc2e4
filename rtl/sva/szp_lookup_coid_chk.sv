// Client order ID table checks

module szp_lookup_coid_chk #(
    parameter int unsigned QUEUE_DEPTH = 4
) (
    input logic clk,
    input logic rst,
    input logic accept,
    input logic ledger_valid,
    input logic ledger_new,
    input logic ledger_plan,
    input logic insert_valid,
    input logic move_valid,
    input logic delete_request,
    input logic queue_read,
    input logic chain_read,
    input logic queue_push,
    input logic [QUEUE_DEPTH-1:0] queue_valid,
    input logic queue_check,
    input logic queue_pop
);

  // An accepted new order always has a place planned
  assert property (@(posedge clk) disable iff (rst)
      accept && ledger_valid && ledger_new |-> ledger_plan)
  else $error("szp_lookup_coid: accepted order without a planned position");

  // The location table takes one write per cycle
  assert property (@(posedge clk) disable iff (rst) insert_valid |-> !move_valid)
  else $error("szp_lookup_coid: insert and chain move share a cycle");

  // The location read port serves one user per cycle
  assert property (@(posedge clk) disable iff (rst)
      32'(delete_request) + 32'(queue_read) + 32'(chain_read) <= 1);

  // Invalidation queue
  assert property (@(posedge clk) disable iff (rst)
      queue_push |-> !(&queue_valid) || (queue_check && queue_pop))
  else $error("szp_lookup_coid: invalidation queue overflow");
  assert property (@(posedge clk) disable iff (rst) queue_check |-> |queue_valid);

endmodule

bind szp_lookup_coid szp_lookup_coid_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_lookup_coid_chk (
    .clk           (clk),
    .rst           (rst),
    .accept        (accept),
    .ledger_valid  (stage_valid[STAGE_LEDGER]),
    .ledger_new    (stage_new[STAGE_LEDGER]),
    .ledger_plan   (stage_plan[STAGE_LEDGER].valid),
    .insert_valid  (insert_target[0].valid),
    .move_valid    (events.move.valid),
    .delete_request(delete_request),
    .queue_read    (queue_read),
    .chain_read    (chain_read),
    .queue_push    (queue_push),
    .queue_valid   (queue_valid),
    .queue_check   (queue_check),
    .queue_pop     (queue_pop)
);
