// Rate unit testbench, one session

module tb_szp_rate_small;
  tb_szp_rate_bench #(
      .NUM_SESSIONS(1),
      .NUM_ACCOUNTS(256)
  ) u_bench ();
endmodule
