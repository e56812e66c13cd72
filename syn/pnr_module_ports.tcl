# Modules left out of a part at its ports

# A part that holds a unit's own logic cannot leave a sub-module out in its
# wrapper, because the unit instantiates it. The part names such modules in
# SYNTH_BLACKBOXES instead, which the front end reads as black boxes, and
# this hook replaces every instance of them by ports of the part. A pin that
# the instance reads becomes an output and a pin that it drives becomes an
# input, named by the instance path and the pin (u_seq.u_walk.layer_valid),
# so every signal of a left-out module meets the port budget of the SDC. The
# clock pins are dropped, because the left-out modules run on the part's own
# clock. A reset pin stays a port like any other. A net that runs from port to
# port without touching the part's logic is dropped too, with any input that
# drives nothing, so that the part needs fewer pin slots.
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
opt_clean -purge

# List the selected objects of the part by name
proc sx_list {pattern} {
  set text [tee -q -s result.string select -list {*}$pattern]
  set names {}
  foreach line [split [string trim $text] "\n"] {
    if {$line ne ""} {
      lappend names [string range $line [expr {[string first / $line] + 1}] end]
    }
  }
  return $names
}

# Split the ports that meet another port into bits. A left-out module often
# feeds another one or a port of the wrapper directly (the gather's column
# bits into the packer), and these nets touch no logic of the part.
select -set sx_inputs $top/i:*
select -set sx_outputs $top/o:*
set meeting [concat [sx_list "@sx_outputs %ci1 @sx_inputs %i"] \
    [sx_list "@sx_inputs %co1 @sx_outputs %i"]]
select -clear
if {[llength $meeting] > 0} {
  foreach name $meeting {
    select -add $top/w:$name
  }
  splitnets -ports -format _ %
  select -clear
}

# Drop every output bit that an input drives directly
set through 0
foreach name [sx_list "$top/o:*"] {
  if {[llength [sx_list "$top/w:$name %ci1 $top/i:* %i"]] > 0} {
    delete -output $top/w:$name
    incr through
  }
}
opt_clean -purge

# Drop every input that then drives nothing
set unused 0
foreach name [sx_list "$top/i:*"] {
  if {$name ne "clk" && [llength [sx_list "$top/w:$name %co1"]] == 1} {
    delete -input $top/w:$name
    incr unused
  }
}
opt_clean -purge
puts "pnr_module_ports: dropped $through port-to-port output bits and $unused unused inputs"
