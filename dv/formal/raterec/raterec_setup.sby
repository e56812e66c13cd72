# Bounded search from reset for a rate recovery setup that starts a row of
# either E set off the rank of k0 plus its row number times the row length,
# modulo Ncb'. Depth 45 covers a whole setup with the row step reduced bit by
# bit. Run by hand; it does not finish in the time of make formal.

[options]
mode bmc
depth 45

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
