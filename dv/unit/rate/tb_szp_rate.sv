// Rate unit testbench, four sessions

module tb_szp_rate;
  tb_szp_rate_bench #(
      .NUM_SESSIONS(4),
      .NUM_ACCOUNTS(16)
  ) u_bench ();
endmodule
