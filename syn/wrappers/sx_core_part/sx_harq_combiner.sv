// HARQ combiner stand-in of the core layout part

module sx_harq_combiner (
    input logic clk,
    input logic rst_n,

    sx_job_if.sink        job,
    sx_ctx_if.holder      ctx,
    sx_ibuf_if.reader     ibuf,
    sx_axi_if.manager     sb,
    sx_load_if.loader     load,
    sx_commit_if.follower commit,
    sx_drain_if.reporter  drain,
    sx_status_if.reporter status,
    sx_cfg_if.soft_buffer cfg
);

  // Leave the unit out, but drive the soft-buffer write valids and the
  // response ready, which the core's write count reads, from the part's
  // ports on the low read data bits
  assign sb.awvalid = sb.rdata[0];
  assign sb.wvalid  = sb.rdata[1];
  assign sb.bready  = sb.rdata[2];

endmodule
