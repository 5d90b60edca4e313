# Home node timing constraints, 600 MHz

set clock_period 1667
set input_max 500
set input_min 50
set output_max 500
set output_min -20

create_clock -name clk -period $clock_period [get_ports clk_i]

# Apply separate late and early delays on every port
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Model the neighbouring logic
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
