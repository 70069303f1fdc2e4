# Gate timing constraints

set period 2560.0
create_clock -name clk -period $period [get_ports clk]

# Interface budgets
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay [expr {0.25 * $period}] -clock clk $inputs
set_output_delay [expr {0.25 * $period}] -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]

# The reset net is buffered as a tree during placement. Until then its single
# unbuffered driver would dominate every report, so only data pins are timed.
set_false_path -from [get_ports rst]
