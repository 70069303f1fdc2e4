# Gate timing constraints

set period 2560.0
create_clock -name clk -period $period [get_ports clk]

# Interface budgets
# The neighbouring logic takes a quarter of the period before every input and
# after every output. For hold, every input changes no earlier than 100 ps
# after the clock and every output must hold until 100 ps after it, as in the
# layout constraints.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {0.25 * $period}] -clock clk $inputs
set_output_delay -max [expr {0.25 * $period}] -clock clk [all_outputs]
set_input_delay -min 100.0 -clock clk $inputs
set_output_delay -min -100.0 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]

# The reset net is buffered as a tree during placement. Until then its single
# unbuffered driver would dominate every report, so only data pins are timed.
set_false_path -from [get_ports rst]
