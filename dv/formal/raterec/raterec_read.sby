# k-induction that the intake buffer reads every filler position and every
# position at or past Ncb as zero, for any rank map that the setup forms,
# with pieces, releases and RAM data free.

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang sx_pkg.sv sx_raterec_pkg.sv sx_ram_1r1w_free.sv sx_raterec_accum.sv sx_raterec_read_formal.sv --top sx_raterec_read_formal
prep -top sx_raterec_read_formal

[files]
rtl/pkg/sx_pkg.sv
rtl/raterec/sx_raterec_pkg.sv
dv/formal/common/sx_ram_1r1w_free.sv
rtl/raterec/sx_raterec_accum.sv
dv/formal/raterec/sx_raterec_read_formal.sv
