// Reference hold checks at the top

module szp_gate_reference_chk (
    input logic       clk,
    input logic       rst,
    input logic       static_busy,
    input logic       s_ref_tready,
    input logic [1:0] framer_waiting,
    input logic       framer_block,
    input logic [2:0] queue_count,
    input logic       queue_push
);

  logic [2:0] waiting;

  assign waiting = queue_count + 3'(queue_push);

  // Check that the framer's count of waiting updates matches the static unit's queue
  assert property (@(posedge clk) disable iff (rst) 3'(framer_waiting) == waiting)
  else $error("szp_gate_reference_chk: framer counts %0d waiting updates, queue holds %0d",
              framer_waiting, waiting);

  // Check that s_ref is held through the sweep and while two updates wait
  assert property (@(posedge clk) disable iff (rst) static_busy |-> !s_ref_tready)
  else $error("szp_gate_reference_chk: s_ref ready during the reference table sweep");

  assert property (@(posedge clk) disable iff (rst)
      !static_busy |-> framer_block == (waiting >= 3'd2))
  else $error("szp_gate_reference_chk: s_ref hold %b with %0d updates waiting", framer_block,
              waiting);

endmodule

bind szp_gate szp_gate_reference_chk u_gate_reference_chk (
    .clk           (clk),
    .rst           (rst),
    .static_busy   (static_busy),
    .s_ref_tready  (s_ref_tready),
    .framer_waiting(u_reference_framer.g_updates.waiting),
    .framer_block  (u_reference_framer.update_block),
    .queue_count   (u_static.u_reference.count),
    .queue_push    (u_static.u_reference.push)
);
