// Positions index free list checks

module szp_lookup_freelist_chk
  import szp_pkg::*;
#(
    parameter int unsigned NUM_HANDLES = 65536,
    parameter int unsigned ROW_W = 15,
    parameter int unsigned COUNT_W = 17
) (
    input logic clk,
    input logic rst,
    input logic init_valid,
    input logic pop_first,
    input logic pop_second,
    input logic push_valid,
    input logic [1:0] head_valid,
    input logic [ROW_W:0] read_pointer,
    input logic [ROW_W:0] write_pointer,
    input logic [3:0] prefetch_count,
    input logic [COUNT_W-1:0] count
);

  // Pops take only indices that are ready
  assert property (@(posedge clk) disable iff (rst) pop_first |-> head_valid[0])
  else $error("szp_lookup_freelist: pop without a ready index");
  assert property (@(posedge clk) disable iff (rst)
      pop_second |-> (pop_first ? head_valid[1] : head_valid[0]))
  else $error("szp_lookup_freelist: second pop without a ready index");

  // Pushes never exceed the handles, pops never underflow
  assert property (@(posedge clk) disable iff (rst)
      push_valid |-> 32'(count) + 1 <= NUM_HANDLES + 32'(pop_first) + 32'(pop_second));
  assert property (@(posedge clk) disable iff (rst) 32'(pop_first) + 32'(pop_second) <= 32'(count));

  // The ring never wraps over unread rows
  logic [ROW_W:0] rows_used;
  assign rows_used = write_pointer - read_pointer;
  assert property (@(posedge clk) disable iff (rst) 32'(rows_used) <= NUM_HANDLES / 2);
  assert property (@(posedge clk) disable iff (rst) prefetch_count <= 4'd8);

  // Nothing moves during the sweep
  assert property (@(posedge clk) disable iff (rst)
      init_valid |-> !pop_first && !pop_second && !push_valid);

endmodule

bind szp_lookup_freelist szp_lookup_freelist_chk #(
    .NUM_HANDLES(NUM_HANDLES),
    .ROW_W(ROW_W),
    .COUNT_W(COUNT_W)
) u_lookup_freelist_chk (
    .clk           (clk),
    .rst           (rst),
    .init_valid    (init_valid),
    .pop_first     (pop_first),
    .pop_second    (pop_second),
    .push_valid    (push_valid),
    .head_valid    (head_valid),
    .read_pointer  (read_pointer),
    .write_pointer (write_pointer),
    .prefetch_count(prefetch_count),
    .count         (count)
);
