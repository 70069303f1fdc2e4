// Configuration testbench at the tiny build size

module tb_config_tiny;
  tb_config #(
      .NUM_SESSIONS(szp_pkg::TINY_SESSIONS),
      .NUM_ACCOUNTS(szp_pkg::TINY_ACCOUNTS),
      .NUM_INSTRUMENTS(szp_pkg::TINY_INSTRUMENTS),
      .NUM_HANDLES(szp_pkg::TINY_HANDLES),
      .NAME("config_tiny")
  ) tb ();
endmodule
