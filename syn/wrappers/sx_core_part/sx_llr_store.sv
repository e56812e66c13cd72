// LLR store stand-in of the core layout part

module sx_llr_store (
    input logic               clk,
    input logic               rst_n,
          sx_load_if.store    load,
          sx_bank_if.store    bank,
          sx_readout_if.store readout,
          sx_repair_if.user   repair,
          sx_sweep_if.store   sweep
);

  // Leave the unit out. Its outputs stay undriven, and nothing that the
  // part keeps reads them.

endmodule
