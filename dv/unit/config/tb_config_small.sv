// Configuration testbench at the small build size

module tb_config_small;
  tb_config #(
      .NUM_SESSIONS(szp_pkg::SMALL_SESSIONS),
      .NUM_ACCOUNTS(szp_pkg::SMALL_ACCOUNTS),
      .NUM_INSTRUMENTS(szp_pkg::SMALL_INSTRUMENTS),
      .NUM_HANDLES(szp_pkg::SMALL_HANDLES),
      .NAME("config_small")
  ) tb ();
endmodule
