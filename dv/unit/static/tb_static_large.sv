// Static check testbench at the large build size

module tb_static_large;
  tb_static #(
      .NUM_INSTRUMENTS(szp_pkg::LARGE_INSTRUMENTS),
      .NAME("static_large")
  ) tb ();
endmodule
