// Job plan checker

module sx_harq_plan_chk
  import sx_pkg::*;
  import sx_harq_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      accept,
    input job_t      in_job,
    input ctx_snap_t in_snap
);

  // Each job record meets the context of its own start
  a_pairing :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> (in_snap.handle == in_job.handle) && (in_snap.slot == in_job.desc.slot));

endmodule

bind sx_harq_plan sx_harq_plan_chk u_sx_harq_plan_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .accept (accept),
    .in_job (in_job),
    .in_snap(in_snap)
);
