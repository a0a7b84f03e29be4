# Unit layout timing constraints (times in ps)

set clk_period 1739

# Core clock, 575 MHz
create_clock -name clk -period $clk_period [get_ports clk]

# Port environment
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 $data_outputs

# Give every unit port, the reset included, the budget of a link port, 30%
# of the period on the far side. The unit reset comes from a synchronizer
# flop in the switch, so its release is an ordinary timed path here. Paths
# that cross units are timed whole only by make synth.
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $data_inputs
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] $data_outputs

# Minimum delays are a flop's clock-to-output on inputs and the negative of
# its hold time on outputs
set_input_delay -clock clk -min 40 $data_inputs
set_output_delay -clock clk -min -20 $data_outputs
