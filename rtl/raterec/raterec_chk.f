rtl/raterec/sx_rate_recovery_chk.sv
