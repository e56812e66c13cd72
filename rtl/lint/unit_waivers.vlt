`verilator_config

// A unit linted as its own top has no partner on its interface ports, so the
// far side of every interface signal reads as undriven or unused. The
// shipped tops are linted without these waivers.
lint_off -rule UNDRIVEN -file "*rtl/if/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
