# Worst path of a synthesized unit, slow corner, no wires

foreach lib [concat $::env(SX_LIBS) $::env(SX_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $::env(SX_OUT)/netlist.v
link_design $::env(SX_TOP)
read_sdc $::env(SX_SDC)

# Leave the reset out because it is not buffered before placement
if {[llength [get_ports -quiet rst_n]] > 0} {
  set_false_path -from [get_ports rst_n]
}

set report $::env(SX_OUT)/timing.rpt
report_checks -path_delay max -group_path_count 1 -digits 1 > $report
report_checks -path_delay max -group_path_count 1 -digits 1 \
  -from [all_registers -clock_pins] -to [all_registers -data_pins] >> $report
report_worst_slack -max -digits 1 >> $report
report_tns -digits 1 >> $report
