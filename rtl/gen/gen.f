rtl/gen/sx_bg_tables_pkg.sv
rtl/gen/sx_lift_pkg.sv
rtl/gen/sx_crc_pkg.sv
rtl/gen/sx_layer_order_pkg.sv
rtl/gen/sx_regs_pkg.sv
rtl/gen/sx_sweep_pkg.sv
