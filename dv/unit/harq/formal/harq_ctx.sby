# Inductive proof that no pending slot of the HARQ context table holds a
# new-data flag (pend_new) from reset

[options]
mode prove
depth 3

[engines]
smtbmc

[script]
read_slang sx_pkg.sv sx_ctx_if.sv sx_commit_if.sv sx_ram_1r1w.sv sx_fifo.sv sx_harq_pkg.sv sx_harq_ctx.sv sx_harq_ctx_new_prop.sv sx_harq_ctx_formal.sv --top sx_harq_ctx_formal
prep -top sx_harq_ctx_formal

[files]
rtl/pkg/sx_pkg.sv
rtl/if/sx_ctx_if.sv
rtl/if/sx_commit_if.sv
rtl/common/sx_ram_1r1w.sv
rtl/common/sx_fifo.sv
rtl/harq/sx_harq_pkg.sv
rtl/harq/sx_harq_ctx.sv
dv/unit/harq/formal/sx_harq_ctx_new_prop.sv
dv/unit/harq/formal/sx_harq_ctx_formal.sv
