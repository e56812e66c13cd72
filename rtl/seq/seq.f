rtl/seq/sx_bg_rom.sv
rtl/seq/sx_layer_rom.sv
rtl/seq/sx_seq_pkg.sv
rtl/seq/sx_seq_walk.sv
rtl/seq/sx_seq_edges.sv
rtl/seq/sx_seq_issue.sv
rtl/seq/sx_seq_write.sv
rtl/seq/sx_layer_seq.sv
rtl/seq/sx_seq_top.sv
