// Configuration testbench at the large build size

module tb_config_large;
  tb_config #(
      .NUM_SESSIONS(szp_pkg::LARGE_SESSIONS),
      .NUM_ACCOUNTS(szp_pkg::LARGE_ACCOUNTS),
      .NUM_INSTRUMENTS(szp_pkg::LARGE_INSTRUMENTS),
      .NUM_HANDLES(szp_pkg::LARGE_HANDLES),
      .NAME("config_large")
  ) tb ();
endmodule
