// Positions table checks

module szp_lookup_ai_chk
  import szp_pkg::*;
#(
    parameter int unsigned COUNT_W = 17,
    parameter int unsigned NUM_HANDLES = 65536
) (
    input logic clk,
    input logic rst,
    input logic accept,
    input logic free_valid,
    input logic free_match,
    input logic exe_alloc,
    input logic order_need,
    input logic exe_plan,
    input logic order_plan,
    input logic [1:0] write_valid,
    input logic [1:0][AI_INDEX_W-1:0] write_index,
    input logic [COUNT_W-1:0] free_count,
    input logic park_add,
    input logic park_room,
    input logic exe_full,
    input logic exe_full_formed
);

  // A free names the pair of the slot's execution lane
  assert property (@(posedge clk) disable iff (rst) free_valid |-> free_match)
  else $error("szp_lookup_ai: free of a pair that the execution lane does not hold");

  // Allocations have a planned position
  assert property (@(posedge clk) disable iff (rst) exe_alloc |-> exe_plan);
  assert property (@(posedge clk) disable iff (rst) accept && order_need |-> order_plan)
  else $error("szp_lookup_ai: accepted allocation without a planned position");

  // Two allocations of one slot take different rows
  assert property (@(posedge clk) disable iff (rst)
      exe_alloc && accept && order_need |-> write_index[0] != write_index[1]);

  // The free count stays in range
  assert property (@(posedge clk) disable iff (rst) 32'(free_count) <= NUM_HANDLES);

  // Parked removals never overflow
  assert property (@(posedge clk) disable iff (rst) park_add |-> park_room)
  else $error("szp_lookup_ai: parked removal queue overflow");

  // Rows are in range
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (rst)
        write_valid[lane] |-> 32'(write_index[lane]) < NUM_HANDLES);
  end

  // The full flag formed a cycle early matches the one the plans find
  assert property (@(posedge clk) disable iff (rst) exe_full == exe_full_formed)
  else $error("szp_lookup_ai: full flag %0b formed early, %0b at S+9", exe_full, exe_full_formed);

endmodule

bind szp_lookup_ai szp_lookup_ai_chk #(
    .COUNT_W(COUNT_W),
    .NUM_HANDLES(NUM_HANDLES)
) u_lookup_ai_chk (
    .clk        (clk),
    .rst        (rst),
    .accept     (accept),
    .free_valid (free_valid),
    .free_match (ledger_free_match),
    .exe_alloc  (ledger_exe_alloc),
    .order_need (ledger_order_need),
    .exe_plan   (stage_plan[1][STAGE_LEDGER].valid),
    .order_plan (stage_plan[0][STAGE_LEDGER].valid),
    .write_valid(write_valid),
    .write_index(write_index),
    .free_count (free_count),
    .park_add   (u_core.u_writes.cam_add),
    .park_room  (u_core.u_writes.cam_free_found),
    .exe_full   (exe_full),
    .exe_full_formed(exe_full_formed)
);
