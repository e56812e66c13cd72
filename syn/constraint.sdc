# Unit constraints at 333 MHz

# Clock
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]

# Port budget
# Inputs arrive 40 % into the cycle and outputs are sampled 40 % before its
# end, which leaves 60 % for a path from a port to a register or back and 20 %
# for a path through. The minimum delays keep a hold check on every port.
set input_max  [expr {0.40 * $clock_period}]
set input_min  [expr {0.05 * $clock_period}]
set output_max [expr {0.40 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $input_min  $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]
