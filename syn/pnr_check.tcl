# Routed-design checks at both corners

# Load through the flow, which supplies the corners and libraries
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

set report [open $::env(SX_PNR_REPORT) w]

# Read the extracted parasitics
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
  puts $report "parasitics spef"
} else {
  puts $report "parasitics missing"
}

# Count signal nets without wires
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "signal_nets $signal_nets"
puts $report "unrouted_nets $unrouted"

# Report the worst slack of each corner and check
foreach corner $::env(CORNERS) {
  foreach {check kind} {setup max hold min} {
    set slack [sta::worst_slack -$kind -scene $corner]
    puts $report "slack_${check}_$corner [format %.1f $slack]"
    report_checks -path_delay $kind -scenes $corner -group_path_count 1 -digits 1 \
      > $::env(REPORTS_DIR)/sx_${check}_$corner.rpt
  }
}

# Count instances and area
set block [ord::get_db_block]
puts $report "instances [llength [$block getInsts]]"
set micron [$block getDbUnitsPerMicron]
puts $report "core_area_um2 [format %.0f [expr {[[$block getCoreArea] area] / double($micron * $micron)}]]"
close $report
