# Unit constraints for place and route

set period 2560.0
create_clock -name clk -period $period [get_ports clk]

# Budget the ports
# A neighbouring unit launches every input from a register and captures every
# output in one, and its logic takes a quarter of the period. The minimum
# delays assume no logic at all on the far side, so inputs get hold repair.
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -max [expr {0.25 * $period}] -clock clk $inputs
set_input_delay -min 0.0 -clock clk $inputs
set_output_delay -max [expr {0.25 * $period}] -clock clk $outputs
set_output_delay -min 0.0 -clock clk $outputs

# Model the neighbouring driver and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 $outputs
