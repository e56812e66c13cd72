// CRC and output stand-in of the core layout part

module sx_crc_output (
    input logic                   clk,
    input logic                   rst_n,
          sx_job_if.sink          job,
          sx_check_if.output_unit check,
          sx_readout_if.reader    readout,
          sx_repair_if.user       repair,
          sx_axis_if.source       res,
          sx_status_if.reporter   status,
          sx_status_if.collector  status_front,
          sx_status_if.collector  status_intake,
          sx_status_if.collector  status_combiner,
          sx_drain_if.reporter    drain,
          sx_commit_if.follower   msg
);

  // Bring the online test's message valid out on the result stream
  assign res.tvalid = msg.valid;

endmodule
