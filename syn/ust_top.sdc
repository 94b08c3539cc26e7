create_clock -name clk -period 2500 [get_ports clk]

# Clock uncertainty before the clock tree: 25 ps of jitter and 50 ps for the skew that the tree
# will add. Hold takes the skew alone, because jitter does not move a check on the same edge.
set_clock_uncertainty -setup 75 [all_clocks]
set_clock_uncertainty -hold 50 [all_clocks]

# data ports
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max 500 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max 500 [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

# slew limit of the cell library, so that wide nets are buffered before timing
set_max_transition 320 [current_design]

# port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# The reset input is not timed before placement because its net is left unbuffered
# until layout. It only clears the reset synchronizer.
set_false_path -from [get_ports rst_n]
