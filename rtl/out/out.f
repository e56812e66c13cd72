rtl/out/sx_out_pkg.sv
rtl/out/sx_out_crc.sv
rtl/out/sx_out_issue.sv
rtl/out/sx_out_gather.sv
rtl/out/sx_out_pack.sv
rtl/out/sx_out_block.sv
rtl/out/sx_out_sender.sv
rtl/out/sx_crc_output.sv
