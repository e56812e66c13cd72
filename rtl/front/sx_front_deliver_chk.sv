// Consumer delivery checker

module sx_front_deliver_chk
  import sx_pkg::*;
  import sx_front_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    out_valid [CONSUMERS],
    input logic    out_ready [CONSUMERS],
    input job_t    out_job   [CONSUMERS],
    input epoch_t  out_epoch [CONSUMERS],
    input logic    out_decode[CONSUMERS],
    input handle_t next      [CONSUMERS]
);

  for (genvar k = 0; k < CONSUMERS; k++) begin : g_consumer
    logic   valid;
    job_t   job;
    epoch_t epoch;
    logic   decode;

    logic   waiting_q;
    job_t   job_q;
    epoch_t epoch_q;
    logic   decode_q;

    assign valid  = out_valid[k];
    assign job    = out_job[k];
    assign epoch  = out_epoch[k];
    assign decode = out_decode[k];

    always_ff @(posedge clk) begin
      waiting_q <= rst_n && valid && !out_ready[k];
      job_q     <= job;
      epoch_q   <= epoch;
      decode_q  <= decode;
    end

    // A record holds until its consumer takes it
    a_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        waiting_q |-> valid && (job == job_q) && (epoch == epoch_q) && (decode == decode_q));

    // Records leave in handle order
    a_order :
    assert property (@(posedge clk) disable iff (!rst_n) valid |-> job.handle == next[k]);

    // A decoded job carries no reject code
    a_decode_accepted :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && decode |-> job.reject == REJ_NONE);
  end

endmodule

bind sx_front_deliver sx_front_deliver_chk u_sx_front_deliver_chk (.*);
