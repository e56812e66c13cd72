// Shift network stand-in of the core layout part

module sx_shift_network (
    input logic                   clk,
    input logic                   rst_n,
          sx_bank_if.datapath_in  bank,
          sx_shift_if.network     shift,
          sx_repair_if.user       repair,
          sx_lane_test_if.shifter test,
          sx_lanes_if.source      lanes
);

  // Leave the unit out. Its outputs stay undriven, and nothing that the
  // part keeps reads them.

endmodule
