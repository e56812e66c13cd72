// Node-processor array stand-in of the core layout part

module sx_np_array (
    input logic                   clk,
    input logic                   rst_n,
          sx_np_if.array          np,
          sx_lanes_if.sink        lanes,
          sx_bank_if.datapath_out bank,
          sx_repair_if.user       repair,
          sx_lane_test_if.dut     test
);

  // Leave the unit out. Its outputs stay undriven, and nothing that the
  // part keeps reads them.

endmodule
