rtl/raterec/sx_rate_recovery_chk.sv
rtl/raterec/sx_raterec_accum_chk.sv
