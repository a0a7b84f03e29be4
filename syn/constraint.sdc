# Qinling-PSW timing constraints (times in ps)

set clk_period 1739

# Core clock, 575 MHz
create_clock -name clk -period $clk_period [get_ports clk]

# Port environment
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 $data_outputs

# The data link layer launches every input from its own flop and captures
# every output in its own flop, and it keeps 30% of the period on each side.
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $data_inputs
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] $data_outputs

# Minimum delays are the partner flop's clock-to-output on inputs and the
# negative of its hold time on outputs.
set_input_delay -clock clk -min 40 $data_inputs
set_output_delay -clock clk -min -20 $data_outputs

# The reset input is asynchronous. Assertion acts at once and release is
# retimed by qps_reset_sync, so no path from the port has a cycle to meet.
set_false_path -from [get_ports rst_n]
