// Epoch manager proof harness

module sx_test_epochs_formal
  import sx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              start_pending,
    input logic              job_started,
    input logic              start_blocked,
    input logic              queue_empty,
    input logic              close_request,
    input logic              abort_ack,
    input logic              ctx_ready,
    input logic              msg_ready,
    input logic              combined_valid,
    input epoch_t            combined_epoch,
    input logic              output_valid,
    input epoch_t            output_epoch,
    input logic        [5:0] epoch_jobs,
    input logic              decoder_idle,
    input logic              bank_waiting,
    input logic              sb_writes_idle,
    input logic              sweep_start,
    input logic              sweep_pass,
    input logic              sweep_fail,
    input logic              repair_done,
    input array_mode_e       mode
);

  localparam int SLOTS_OPEN = EPOCHS_OPEN_MAX;
  localparam int SLOT_W = 2;
  localparam int COUNT_W = HANDLE_W + 1;

  logic   started_q = 1'b0;
  logic   start_pending_q;
  logic   job_started_q;
  logic   new_request;
  logic   sweeping_q;
  logic   commit;
  epoch_t epoch_number;
  logic   start_allowed;
  logic   sweep_hold;

  sx_epoch_if epoch ();
  sx_commit_if ctx_commit ();
  sx_commit_if msg ();
  sx_drain_if drain_combiner ();
  sx_drain_if drain_output ();

  assign epoch.start_pending = start_pending;
  assign epoch.job_started = job_started;
  assign epoch.start_blocked = start_blocked;
  assign epoch.queue_empty = queue_empty;
  assign epoch.close_request = close_request;
  assign epoch.abort_ack = abort_ack;
  assign ctx_commit.ready = ctx_ready;
  assign msg.ready = msg_ready;
  assign drain_combiner.valid = combined_valid;
  assign drain_combiner.handle = '0;
  assign drain_combiner.epoch = combined_epoch;
  assign drain_output.valid = output_valid;
  assign drain_output.handle = '0;
  assign drain_output.epoch = output_epoch;
  assign epoch_number = epoch.epoch;
  assign start_allowed = epoch.start_allowed;
  assign commit = ctx_commit.valid && !logic'(ctx_commit.action);

  sx_test_epochs u_epochs (
      .clk           (clk),
      .rst_n         (rst_n),
      .epoch         (epoch),
      .ctx_commit    (ctx_commit),
      .msg           (msg),
      .drain_combiner(drain_combiner),
      .drain_output  (drain_output),
      .epoch_jobs    (epoch_jobs),
      .decoder_idle  (decoder_idle),
      .bank_waiting  (bank_waiting),
      .sb_writes_idle(sb_writes_idle),
      .sweep_wanted  (),
      .sweep_hold    (sweep_hold),
      .sweep_start   (sweep_start),
      .sweep_pass    (sweep_pass),
      .sweep_fail    (sweep_fail),
      .repair_update (),
      .repair_done   (repair_done),
      .mode          (mode)
  );

  // Jobs of each open epoch, by the low bits of its number
  epoch_t               slot_epoch    [SLOTS_OPEN];
  logic   [COUNT_W-1:0] slot_jobs     [SLOTS_OPEN];
  logic   [COUNT_W-1:0] slot_writes   [SLOTS_OPEN];
  logic   [COUNT_W-1:0] slot_output   [SLOTS_OPEN];
  logic                 slot_used     [SLOTS_OPEN];
  logic                 slot_swept    [SLOTS_OPEN];
  logic                 slot_passed   [SLOTS_OPEN];
  logic   [ SLOT_W-1:0] commit_slot;
  logic   [ SLOT_W-1:0] combined_slot;
  logic   [ SLOT_W-1:0] output_slot;
  logic                 qualified;

  assign commit_slot   = ctx_commit.epoch[SLOT_W-1:0];
  assign combined_slot = combined_epoch[SLOT_W-1:0];
  assign output_slot   = output_epoch[SLOT_W-1:0];

  // Count each epoch's jobs and writebacks, and note whether a sweep that
  // started after its close and its last writeback has passed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS_OPEN; s++) begin
        slot_epoch[s]  <= '0;
        slot_jobs[s]   <= '0;
        slot_writes[s] <= '0;
        slot_output[s] <= '0;
        slot_used[s]   <= 1'b0;
        slot_swept[s]  <= 1'b0;
        slot_passed[s] <= 1'b0;
      end
    end else begin
      for (int s = 0; s < SLOTS_OPEN; s++) begin
        if (job_started && (epoch_number[SLOT_W-1:0] == SLOT_W'(s)) &&
            (!slot_used[s] || (slot_epoch[s] != epoch_number))) begin
          slot_epoch[s]  <= epoch_number;
          slot_jobs[s]   <= COUNT_W'(1);
          slot_writes[s] <= '0;
          slot_output[s] <= '0;
          slot_used[s]   <= 1'b1;
          slot_swept[s]  <= 1'b0;
          slot_passed[s] <= 1'b0;
        end else begin
          if (job_started && (epoch_number[SLOT_W-1:0] == SLOT_W'(s))) begin
            slot_jobs[s] <= slot_jobs[s] + 1'b1;
          end
          if (combined_valid && (combined_slot == SLOT_W'(s))) begin
            slot_writes[s] <= slot_writes[s] + 1'b1;
          end
          if (output_valid && (output_slot == SLOT_W'(s))) begin
            slot_output[s] <= slot_output[s] + 1'b1;
          end
          if (sweep_start) begin
            slot_swept[s] <= slot_used[s] && (slot_epoch[s] != epoch_number) &&
                (slot_writes[s] == slot_jobs[s]);
          end else if (sweep_fail) begin
            slot_swept[s] <= 1'b0;
          end
          if (sweep_pass && slot_swept[s]) begin
            slot_passed[s] <= 1'b1;
          end
        end
      end
    end
  end

  // Start the trace in reset
  always_ff @(posedge clk) begin
    started_q       <= 1'b1;
    start_pending_q <= start_pending;
    job_started_q   <= job_started;
  end

  // A request that follows no waiting one is raised only while starts are
  // allowed, and a start answers a waiting request
  assign new_request = start_pending && (!start_pending_q || job_started_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping_q <= 1'b0;
    end else if (sweep_start) begin
      sweeping_q <= 1'b1;
    end else if (sweep_pass || sweep_fail) begin
      sweeping_q <= 1'b0;
    end
  end

  // Front end, combiner, output and sweep engine
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume (!new_request || start_allowed);
      assume (!job_started || start_pending);
      assume (!start_blocked || (start_pending_q && !start_pending && !job_started));
      assume (!combined_valid || (slot_used[combined_slot] &&
          (slot_epoch[combined_slot] == combined_epoch) &&
          (slot_writes[combined_slot] != slot_jobs[combined_slot])));
      assume (!output_valid || (slot_used[output_slot] &&
          (slot_epoch[output_slot] == output_epoch) &&
          (slot_output[output_slot] != slot_jobs[output_slot])));
      assume (!sweep_start || (!sweeping_q && !sweep_hold));
      assume (!(sweep_pass || sweep_fail) || (sweeping_q && !sweep_start));
      assume (!(sweep_pass && sweep_fail));
    end
  end

  // Same expression as a_commit_qualified in sx_test_epochs_chk
  assign qualified = slot_used[commit_slot] && (slot_epoch[commit_slot] == ctx_commit.epoch) &&
      slot_passed[commit_slot];

  always_comb begin
    if (started_q && rst_n) begin
      a_commit_qualified : assert (!commit || qualified);
    end
  end

endmodule
