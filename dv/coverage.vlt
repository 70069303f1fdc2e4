`verilator_config

// Count the RTL only: the testbench and the checkers keep their cover points
coverage_off -file "dv/*"
coverage_off -file "rtl/sva/*"
