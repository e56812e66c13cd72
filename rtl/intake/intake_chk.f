rtl/intake/sx_llr_intake_chk.sv
