// Job record consumer model

module sx_front_tb_consumer (
    input logic clk,
    input logic rst_n,
    sx_job_if.sink job
);
  import sx_pkg::*;
  import sx_front_tb_pkg::*;

  record_t records             [$];
  int      ready_percent = 100;
  int      protocol_errors;
  longint  cycle;
  logic    held;
  job_t    held_job;
  epoch_t  held_epoch;
  logic    held_decode;

  always @(posedge clk) cycle <= cycle + 1;

  // Take records at a random pace
  always @(posedge clk) begin
    if (!rst_n) begin
      job.ready <= 1'b0;
      held      <= 1'b0;
    end else begin
      if (job.valid && job.ready) begin
        records.push_back('{job.job, job.epoch, job.decode, cycle});
      end
      job.ready <= ($urandom_range(99) < 32'(ready_percent));

      // An offered record stays, unchanged, until it is taken
      if (held && (!job.valid || job.job != held_job || job.epoch != held_epoch
                   || job.decode != held_decode)) begin
        protocol_errors++;
        $display("consumer %m: record changed or withdrawn before it was taken");
      end
      held        <= job.valid && !job.ready;
      held_job    <= job.job;
      held_epoch  <= job.epoch;
      held_decode <= job.decode;
    end
  end

endmodule
