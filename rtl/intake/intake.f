rtl/intake/sx_intake_pkg.sv
rtl/intake/sx_intake_chunks.sv
rtl/intake/sx_llr_intake.sv
