rtl/np/sx_np_array_chk.sv
