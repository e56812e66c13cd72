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

// Interface fields that the shipped top carries but no unit reads:
// APB byte strobes and protection are ignored by the register map.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sx_apb_if.sv" -match "*'pstrb'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sx_apb_if.sv" -match "*'pprot'*"
// Writes use one ID, and only the error bit of a response changes the outcome.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sx_axi_if.sv" -match "*'bid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sx_axi_if.sv" -match "*'bresp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sx_axi_if.sv" -match "*'rresp'*"
// The combiner follows code-block order itself; the tag is for checkers.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sx_ibuf_if.sv" -match "*'full_tag'*"
// The output unit reads only the fields of the code-block record it needs.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sx_check_if.sv" -match "*'req_cb'*"
// The array frames a layer by p1_first and the shifted column by p1_valid,
// and the sequencer matches layer reports by order.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sx_np_if.sv" -match "*'p1_last'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sx_np_if.sv" -match "*'done_slot'*"
// The array registers the iteration-zero flag from its value a cycle ahead
// (p1_next_iter0); p1_iter0 is kept for the array's checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sx_np_if.sv" -match "*'p1_iter0'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sx_lanes_if.sv" -match "*'valid'*"
// The slot RAM's row write enables are gathered for the DMA's checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/harq/sx_sb_dma.sv" -match "*'row_wr_en'*"
// Group tests rotate within 16 lanes and take the offset from bits 8:5.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sx_lane_test_if.sv" -match "*'rotate'*"
// The epoch manager keeps four epochs and indexes them by the low bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sx_drain_if.sv" -match "*'epoch'*"
