rtl/seq/sx_bg_rom_chk.sv
rtl/seq/sx_layer_rom_chk.sv
rtl/seq/sx_seq_walk_chk.sv
rtl/seq/sx_seq_edges_chk.sv
rtl/seq/sx_seq_issue_chk.sv
rtl/seq/sx_seq_write_chk.sv
rtl/seq/sx_layer_seq_chk.sv
