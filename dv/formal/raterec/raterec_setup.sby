# k-induction at the package size, for rows shorter than 2 Ncb', that the
# rate recovery setup starts every row of both E sets at the rank of k0 plus
# its row number times the row length, modulo Ncb'. Run by hand; the
# induction step does not finish in the time of make formal.

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang sx_pkg.sv sx_raterec_pkg.sv sx_raterec_setup.sv sx_raterec_setup_formal.sv --top sx_raterec_setup_formal
prep -top sx_raterec_setup_formal

[files]
rtl/pkg/sx_pkg.sv
rtl/raterec/sx_raterec_pkg.sv
rtl/raterec/sx_raterec_setup.sv
dv/formal/raterec/sx_raterec_setup_formal.sv
