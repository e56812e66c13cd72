rtl/top/sx_sb_write_count.sv
rtl/top/sx_ldpc_core.sv
rtl/top/sx_ldpc_inline.sv
