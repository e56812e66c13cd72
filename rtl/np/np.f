rtl/np/sx_np_pkg.sv
rtl/np/sx_np_lane.sv
rtl/np/sx_np_group.sv
rtl/np/sx_np_array.sv
rtl/np/sx_np_top.sv
