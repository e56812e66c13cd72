# Bounded search from reset, through one whole code block, for a
# circular-buffer position of rate recovery that takes other LLRs than the
# walk places on it. The value task reads the watched position back through
# the combiner port and compares it with the saturated sum of the LLRs that
# the walk places there. The count task counts the additions into a watched
# rank in the add stage, without the datapath. Both are run by hand, not in
# make formal (see doc/verification.rst).

[tasks]
value
count

[options]
mode bmc
depth 40

[engines]
value: abc bmc3
count: smtbmc yices

[script]
value: read_slang sx_pkg.sv sx_job_if.sv sx_run_if.sv sx_ibuf_if.sv sx_fifo.sv sx_ram_1r1w_low.sv sx_raterec_pkg.sv sx_raterec_setup.sv sx_raterec_accum.sv sx_rate_recovery.sv sx_rate_recovery_formal.sv --top sx_rate_recovery_formal -G CHECK_VALUE=1 -G CHECK_COUNT=0
count: read_slang sx_pkg.sv sx_job_if.sv sx_run_if.sv sx_ibuf_if.sv sx_fifo.sv sx_ram_1r1w_low.sv sx_raterec_pkg.sv sx_raterec_setup.sv sx_raterec_accum.sv sx_rate_recovery.sv sx_rate_recovery_formal.sv --top sx_rate_recovery_formal -G CHECK_VALUE=0 -G CHECK_COUNT=1
prep -top sx_rate_recovery_formal

[files]
rtl/pkg/sx_pkg.sv
rtl/if/sx_job_if.sv
rtl/if/sx_run_if.sv
rtl/if/sx_ibuf_if.sv
rtl/common/sx_fifo.sv
dv/formal/raterec/sx_ram_1r1w_low.sv
rtl/raterec/sx_raterec_pkg.sv
rtl/raterec/sx_raterec_setup.sv
rtl/raterec/sx_raterec_accum.sv
rtl/raterec/sx_rate_recovery.sv
dv/formal/raterec/sx_rate_recovery_formal.sv
