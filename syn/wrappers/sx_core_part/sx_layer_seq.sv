// Layer sequencer stand-in of the core layout part

module sx_layer_seq (
    input logic                 clk,
    input logic                 rst_n,
          sx_bank_if.sequencer  bank,
          sx_shift_if.control   shift,
          sx_np_if.sequencer    np,
          sx_check_if.sequencer check,
          sx_sweep_if.sequencer sweep,
          sx_cfg_if.decoder     cfg,
          sx_repair_if.user     repair
);

  // Leave the unit out. Its outputs stay undriven, and nothing that the
  // part keeps reads them.

endmodule
