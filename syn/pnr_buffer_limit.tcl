# Buffer limit of timing repair

# Raise the share of buffers that repair_timing may add, which the tool caps
# at 20 % of the instances by default. The part names the limit in
# SX_MAX_BUFFER_PERCENT.
rename repair_timing_helper sx_repair_timing_helper_default
proc repair_timing_helper { args } {
  sx_repair_timing_helper_default {*}$args -max_buffer_percent $::env(SX_MAX_BUFFER_PERCENT)
}
