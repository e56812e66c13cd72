rtl/seq/sx_bg_rom_chk.sv
rtl/seq/sx_layer_rom_chk.sv
