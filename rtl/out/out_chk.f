rtl/out/sx_crc_output_chk.sv
