// Rate recovery stand-in of the core layout part

module sx_rate_recovery (
    input logic             clk,
    input logic             rst_n,
          sx_job_if.sink    job,
          sx_run_if.sink    runs,
          sx_ibuf_if.writer ibuf
);

  // Leave the unit out. Its outputs stay undriven, and nothing that the
  // part keeps reads them.

endmodule
