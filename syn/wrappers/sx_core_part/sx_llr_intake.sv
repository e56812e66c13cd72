// LLR intake stand-in of the core layout part

module sx_llr_intake (
    input logic                 clk,
    input logic                 rst_n,
          sx_axis_if.sink       llr_in,
          sx_job_if.sink        job,
          sx_run_if.source      runs,
          sx_status_if.reporter status,
          sx_packet_if.reporter packet
);

  // Leave the unit out. Its outputs stay undriven, and nothing that the
  // part keeps reads them.

endmodule
