rtl/raterec/sx_raterec_pkg.sv
rtl/raterec/sx_raterec_setup.sv
rtl/raterec/sx_raterec_accum.sv
rtl/raterec/sx_rate_recovery.sv
