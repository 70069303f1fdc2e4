# Unit constraints for place and route

set period 2560.0
create_clock -name clk -period $period [get_ports clk]

# Budget the ports
# A neighbouring unit launches every input from a register and captures every
# output in one, and its logic takes a quarter of the period.
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -max [expr {0.25 * $period}] -clock clk $inputs
set_output_delay -max [expr {0.25 * $period}] -clock clk $outputs

# Hold at the ports
# The neighbouring register hangs on the same clock tree as this unit's
# registers, which is not built in a unit run, so its clock is taken to arrive
# 100 ps after the ideal edge. An input therefore changes no earlier than
# 100 ps, and an output must hold until 100 ps.
set_input_delay -min 100.0 -clock clk $inputs
set_output_delay -min -100.0 -clock clk $outputs

# Model the neighbouring driver and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 $outputs
