# Unit constraints for place and route

set period 2560.0
create_clock -name clk -period $period [get_ports clk]

# Reference the ports to this unit's own clock tree
# A neighbouring unit's registers hang on the same clock tree as this unit's,
# so every port delay is measured from the clock at one of this unit's
# registers rather than from the ideal edge. Before the tree is built that pin
# sees the ideal edge, and after it the pin carries the tree's latency.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]

# Budget the ports
# A neighbouring unit launches every input from a register and captures every
# output in one, and its logic takes a quarter of the period.
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -max [expr {0.25 * $period}] -clock clk -reference_pin $reference $inputs
set_output_delay -max [expr {0.25 * $period}] -clock clk -reference_pin $reference $outputs

# Hold at the ports
# The driving unit carries the hold budget of a connection. Every output must
# hold until 100 ps after the clock at this unit's registers, and every input is
# taken to change no earlier than 100 ps after it, so the two ends of a
# connection between units meet. The skew between the trees of two units is
# not covered by this budget.
set_input_delay -min 100.0 -clock clk -reference_pin $reference $inputs
set_output_delay -min -100.0 -clock clk -reference_pin $reference $outputs

# Model the neighbouring driver and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 $outputs
