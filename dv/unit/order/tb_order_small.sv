// Order table testbench, 1 session and 8192 handles

module tb_order_small;
  tb_order #(
      .NUM_SESSIONS(1),
      .NUM_HANDLES (8192)
  ) bench ();
endmodule
