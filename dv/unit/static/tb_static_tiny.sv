// Static check testbench at the formal size

module tb_static_tiny;
  tb_static #(
      .NUM_INSTRUMENTS(szp_pkg::TINY_INSTRUMENTS),
      .NAME("static_tiny")
  ) tb ();
endmodule
