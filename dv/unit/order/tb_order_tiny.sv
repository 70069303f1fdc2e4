// Order table testbench, 2 sessions and 8 handles

module tb_order_tiny;
  tb_order #(
      .NUM_SESSIONS(2),
      .NUM_HANDLES (8)
  ) bench ();
endmodule
