# The sequencer issues a layer's phase 2 operations no earlier than its last
# phase 1 read and its last one a cycle later, by k-induction

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang sx_pkg.sv sx_regs_pkg.sv sx_bg_tables_pkg.sv sx_layer_order_pkg.sv sx_sweep_pkg.sv sx_lift_pkg.sv sx_crc_pkg.sv sx_bank_if.sv sx_shift_if.sv sx_np_if.sv sx_check_if.sv sx_sweep_if.sv sx_cfg_if.sv sx_repair_if.sv sx_fifo.sv sx_ram_1r1w.sv sx_bg_rom.sv sx_layer_rom.sv sx_seq_pkg.sv sx_seq_walk.sv sx_seq_edges.sv sx_seq_issue.sv sx_seq_write.sv sx_layer_seq.sv sx_seq_top.sv sx_fifo_pointer_prop.sv sx_layer_seq_write_after_read_prop.sv sx_seq_formal.sv --top sx_seq_formal
prep -top sx_seq_formal

[files]
rtl/pkg/sx_pkg.sv
rtl/gen/sx_regs_pkg.sv
rtl/gen/sx_bg_tables_pkg.sv
rtl/gen/sx_layer_order_pkg.sv
rtl/gen/sx_sweep_pkg.sv
rtl/gen/sx_lift_pkg.sv
rtl/gen/sx_crc_pkg.sv
rtl/if/sx_bank_if.sv
rtl/if/sx_shift_if.sv
rtl/if/sx_np_if.sv
rtl/if/sx_check_if.sv
rtl/if/sx_sweep_if.sv
rtl/if/sx_cfg_if.sv
rtl/if/sx_repair_if.sv
rtl/common/sx_fifo.sv
rtl/common/sx_ram_1r1w.sv
rtl/seq/sx_bg_rom.sv
rtl/seq/sx_layer_rom.sv
rtl/seq/sx_seq_pkg.sv
rtl/seq/sx_seq_walk.sv
rtl/seq/sx_seq_edges.sv
rtl/seq/sx_seq_issue.sv
rtl/seq/sx_seq_write.sv
rtl/seq/sx_layer_seq.sv
rtl/seq/sx_seq_top.sv
dv/formal/common/sx_fifo_pointer_prop.sv
dv/formal/seq/sx_layer_seq_write_after_read_prop.sv
dv/formal/seq/sx_seq_formal.sv
