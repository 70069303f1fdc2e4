// Exposure unit testbench at the large build size


module tb_szp_exposure_large;
  tb_szp_exposure #(
      .NUM_SESSIONS(4),
      .NUM_ACCOUNTS(4096),
      .NUM_HANDLES (65536)
  ) u_bench ();
endmodule
