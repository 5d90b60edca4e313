# Home node timing constraints, 600 MHz

# The flow reads the period for its ABC pass from a variable of this name
set clk_period 1667
set input_max 500
set input_min 50
set output_max 500
set output_min -20

create_clock -name clk -period $clk_period [get_ports clk_i]

# Count port delays from the clock at a reference flop once the layout has
# a clock tree. The layout's clock tree hook names the flop and reads this
# file again. Without it the delays count from the clock edge at clk_i.
set port_reference {}
if {[info exists ::shn_port_reference]} {
  set port_reference [list -reference_pin $::shn_port_reference]
}

# Apply separate late and early delays on every port
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max {*}$port_reference $data_inputs
set_input_delay -clock clk -min $input_min {*}$port_reference $data_inputs
set_output_delay -clock clk -max $output_max {*}$port_reference [all_outputs]
set_output_delay -clock clk -min $output_min {*}$port_reference [all_outputs]

# Model the neighbouring logic
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
