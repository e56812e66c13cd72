rtl/shift/sx_shift_network_chk.sv
