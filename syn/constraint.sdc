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

# Take the first flip-flop by name as the reference register
set flop_clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {![get_property [get_cells -of_objects $pin] is_memory]} {
    lappend flop_clock_pins [get_full_name $pin]
  }
}
set reference_pin [get_pins [lindex [lsort -dictionary $flop_clock_pins] 0]]

# Every port of a part faces a register on the same clock tree as its own
# registers. Both delays of each port are therefore counted from the clock
# pin of the reference register, so that after clock tree synthesis they
# carry the insertion delay of that tree at each corner, as the register on
# the far side would. The clocks are ideal before then, and the reference
# adds nothing.
set_input_delay  -clock clk -max $input_max  -reference_pin $reference_pin $data_inputs
set_input_delay  -clock clk -min $input_min  -reference_pin $reference_pin -add_delay $data_inputs
set_output_delay -clock clk -max $output_max -reference_pin $reference_pin [all_outputs]
set_output_delay -clock clk -min $output_min -reference_pin $reference_pin -add_delay [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]
