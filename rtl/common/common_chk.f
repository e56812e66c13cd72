rtl/common/sx_fifo_chk.sv
