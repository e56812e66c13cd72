`verilator_config

// Checkers observe every port of the module they bind to, whether or not a
// property uses it.
lint_off -rule UNUSEDSIGNAL -file "*_chk.sv"
lint_off -rule UNUSEDPARAM -file "*_chk.sv"

// Packages serve several modules, and a top linted alone uses only part of
// each package in the file list.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/gen/*"

// FIFO count and ready outputs are left open where the unit's own credit
// counter already bounds the FIFO; the checkers still assert no overflow.
lint_off -rule PINCONNECTEMPTY -file "*rtl/intake/*" -match "*'count'"
lint_off -rule PINCONNECTEMPTY -file "*rtl/intake/*" -match "*'in_ready'"
lint_off -rule PINCONNECTEMPTY -file "*rtl/raterec/*" -match "*'count'"
lint_off -rule PINCONNECTEMPTY -file "*rtl/raterec/*" -match "*'in_ready'"

// A unit's job port is named after the record it carries, which is also the
// record's name inside sx_job_if.
lint_off -rule VARHIDDEN -file "*" -match "*'job'*"

// The front end's epoch port is named after the epoch number it carries.
lint_off -rule VARHIDDEN -file "*rtl/if/sx_epoch_if.sv" -match "*'epoch'*"

// The first lane's taps toward higher lanes and the last lane's taps toward
// lower lanes have no neighbour to feed.
lint_off -rule UNUSEDSIGNAL -file "*rtl/shift/sx_shift_network.sv" -match "*'high_tap'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/shift/sx_shift_network.sv" -match "*'low_tap'*"
