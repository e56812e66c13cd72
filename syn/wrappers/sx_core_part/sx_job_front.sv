// Job front end stand-in of the core layout part

module sx_job_front (
    input  logic                  clk,
    input  logic                  rst_n,
           sx_apb_if.completer    apb,
           sx_job_if.source       job_intake,
           sx_job_if.source       job_raterec,
           sx_job_if.source       job_combiner,
           sx_job_if.source       job_output,
           sx_ctx_if.requester    ctx,
           sx_epoch_if.front      epoch,
           sx_status_if.collector status_intake,
           sx_status_if.collector status_combiner,
           sx_status_if.collector status_output,
           sx_status_if.reporter  status_front,
           sx_packet_if.collector packet_intake,
           sx_cfg_if.registers    cfg,
    output logic                  irq
);

  // Leave the unit out. Its outputs stay undriven, and nothing that the
  // part keeps reads them.

endmodule
