rtl/seq/sx_bg_rom.sv
rtl/seq/sx_layer_rom.sv
