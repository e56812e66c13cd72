rtl/shift/sx_shift_slice.sv
rtl/shift/sx_shift_network.sv
rtl/shift/sx_shift_top.sv
