// HARQ job intake

module sx_harq_intake (
    input  logic clk,
    input  logic rst_n,
    // Jobs from the front end
    input  logic job_valid,
    input  logic job_decode,
    output logic job_ready,
    // Context snapshot of the job's slot
    input  logic snap_valid,
    output logic snap_ready,
    // Planner
    output logic plan_valid,
    input  logic plan_ready
);

  logic live_q;
  logic live;

  // Offer and take nothing while in reset, from its first cycle on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign live = rst_n && live_q;

  // Take jobs; those that do not decode are dropped here
  assign plan_valid = job_valid && job_decode && snap_valid;
  assign job_ready = live && (!job_decode || (snap_valid && plan_ready));
  assign snap_ready = plan_valid && plan_ready;

endmodule
