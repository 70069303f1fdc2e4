// Order table testbench, 4 sessions and 65536 handles

module tb_order_large;
  tb_order #(
      .NUM_SESSIONS(4),
      .NUM_HANDLES (65536)
  ) bench ();
endmodule
