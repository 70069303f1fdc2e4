// Order table testbench, 4 sessions and 64 handles

module tb_order_four;
  tb_order #(
      .NUM_SESSIONS(4),
      .NUM_HANDLES (64)
  ) bench ();
endmodule
