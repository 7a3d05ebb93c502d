# Time in ps and capacitance in fF, as in the ASAP7 libraries.
set clock_period 2083
set input_max 625
set input_min 50
set output_max 625
set output_min -20

# CLOCK
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 40 [get_clocks clk]
set_clock_uncertainty -hold 15 [get_clocks clk]
set_clock_transition 20 [get_clocks clk]

# INPUTS
# The reset is synchronous, so rst_n is timed like any other data input.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_input_transition 20 $data_inputs

# OUTPUTS
# The negative minimum stands for a 20 ps hold time at the receiving register.
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
set_load 2 [all_outputs]
