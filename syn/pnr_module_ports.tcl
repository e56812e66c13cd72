# Modules left out of a part at its ports

# A part that holds a unit's own logic cannot leave a sub-module out in its
# wrapper, because the unit instantiates it. The part names such modules in
# SYNTH_BLACKBOXES instead, which the front end reads as black boxes, and
# this hook replaces every instance of them by ports of the part. A pin that
# the instance reads becomes an output and a pin that it drives becomes an
# input, named by the instance path and the pin (u_seq.u_walk.layer_valid),
# so every signal of a left-out module meets the port budget of the SDC. The
# clock pins are dropped, because the left-out modules run on the part's own
# clock. A reset pin stays a port like any other.
set top $::env(DESIGN_NAME)

if {![info exists ::env(SYNTH_BLACKBOXES)] || [llength $::env(SYNTH_BLACKBOXES)] == 0} {
  error "pnr_module_ports: SYNTH_BLACKBOXES names no module"
}

flatten

# Find the instances
set instances {}
foreach module $::env(SYNTH_BLACKBOXES) {
  set found [tee -q -s result.string select -list $top/t:$module]
  if {[string trim $found] eq ""} {
    error "pnr_module_ports: no instance of $module in $top"
  }
  lappend instances $top/t:$module
  foreach instance [split [string trim $found] "\n"] {
    puts "pnr_module_ports: $module at $instance"
  }
}

# Turn the instances into ports
expose -evert {*}$instances

# Drop the clock pins
delete -port $top/w:*.clk
opt_clean
