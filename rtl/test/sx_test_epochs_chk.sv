// Epoch manager checker

module sx_test_epochs_chk
  import sx_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         ctx_valid,
    input logic         ctx_ready,
    input logic         ctx_abort,
    input epoch_t       ctx_epoch,
    input logic         msg_valid,
    input logic         msg_ready,
    input logic         msg_abort,
    input epoch_t       msg_epoch,
    input logic   [2:0] uncommitted,
    input logic         start_allowed,
    input logic         commit_valid,
    input logic         abort_valid,
    input logic         start_pending,
    input epoch_t       epoch_number,
    input logic         job_started,
    input logic         start_blocked,
    input logic         open,
    input logic         over_jobs,
    input logic         no_abort,
    input logic         combined_valid,
    input epoch_t       combined_epoch,
    input logic         sweep_start,
    input logic         sweep_pass,
    input logic         sweep_fail
);

  logic ctx_valid_q;
  logic start_pending_q;

  always_ff @(posedge clk) begin
    ctx_valid_q     <= ctx_valid;
    start_pending_q <= start_pending;
  end

  // The open epoch stays while a start request that took its number waits,
  // and up to the cycle its start is counted
  a_epoch_under_start :
  assert property (@(posedge clk) disable iff (!rst_n) start_pending |-> $stable(
      epoch_number
  ) ##1 $stable(
      epoch_number
  ));

  // A commit is raised only after a cycle with no start waiting
  a_commit_not_under_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_valid && !ctx_valid_q && !ctx_abort |-> !start_pending_q);

  // Requests hold until taken
  a_ctx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_valid && !ctx_ready |=> ctx_valid && $stable(
      ctx_abort
  ) && $stable(
      ctx_epoch
  ));

  a_msg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid && !msg_ready |=> msg_valid && $stable(
      msg_abort
  ) && $stable(
      msg_epoch
  ));

  // At most four uncommitted epochs, and no start at the limit
  a_epoch_limit :
  assert property (@(posedge clk) disable iff (!rst_n) uncommitted <= 3'(EPOCHS_OPEN_MAX));

  a_limit_stops_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      uncommitted == 3'(EPOCHS_OPEN_MAX) |=> !start_allowed);

  // At the limit no epoch stays open, since no job could join it
  a_limit_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      uncommitted == 3'(EPOCHS_OPEN_MAX) && no_abort |-> !open);

  // A head that waits for an older epoch closes the open one
  a_blocked_closes :
  assert property (@(posedge clk) disable iff (!rst_n) start_blocked && open && no_abort |=> !open);

  // No start is allowed into an epoch at or over EPOCH_JOBS
  a_over_jobs_holds :
  assert property (@(posedge clk) disable iff (!rst_n) over_jobs |=> !start_allowed);

  a_pulses_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit_valid && abort_valid));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !ctx_valid && !msg_valid && !start_allowed);

  // Count each open epoch's jobs and writebacks by the low bits of its
  // number, and note whether a sweep that started after its close and its
  // last writeback has passed. make formal proves the same expression over a
  // bounded depth (dv/formal/test/sx_test_epochs_formal.sv).
  localparam int SLOT_W = 2;
  localparam int COUNT_W = HANDLE_W + 1;

  epoch_t               slot_epoch  [EPOCHS_OPEN_MAX];
  logic   [COUNT_W-1:0] slot_jobs   [EPOCHS_OPEN_MAX];
  logic   [COUNT_W-1:0] slot_writes [EPOCHS_OPEN_MAX];
  logic                 slot_used   [EPOCHS_OPEN_MAX];
  logic                 slot_swept  [EPOCHS_OPEN_MAX];
  logic                 slot_passed [EPOCHS_OPEN_MAX];
  logic   [ SLOT_W-1:0] commit_slot;
  logic                 qualified;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < EPOCHS_OPEN_MAX; s++) begin
        slot_epoch[s]  <= '0;
        slot_jobs[s]   <= '0;
        slot_writes[s] <= '0;
        slot_used[s]   <= 1'b0;
        slot_swept[s]  <= 1'b0;
        slot_passed[s] <= 1'b0;
      end
    end else begin
      for (int s = 0; s < EPOCHS_OPEN_MAX; s++) begin
        if (job_started && (epoch_number[SLOT_W-1:0] == SLOT_W'(s)) &&
            (!slot_used[s] || (slot_epoch[s] != epoch_number))) begin
          slot_epoch[s]  <= epoch_number;
          slot_jobs[s]   <= COUNT_W'(1);
          slot_writes[s] <= '0;
          slot_used[s]   <= 1'b1;
          slot_swept[s]  <= 1'b0;
          slot_passed[s] <= 1'b0;
        end else begin
          if (job_started && (epoch_number[SLOT_W-1:0] == SLOT_W'(s))) begin
            slot_jobs[s] <= slot_jobs[s] + 1'b1;
          end
          if (combined_valid && (combined_epoch[SLOT_W-1:0] == SLOT_W'(s))) begin
            slot_writes[s] <= slot_writes[s] + 1'b1;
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

  assign commit_slot = ctx_epoch[SLOT_W-1:0];
  assign qualified = slot_used[commit_slot] && (slot_epoch[commit_slot] == ctx_epoch) &&
      slot_passed[commit_slot];

  a_commit_qualified :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_valid && !ctx_abort |-> qualified);

endmodule

bind sx_test_epochs sx_test_epochs_chk u_epochs_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctx_valid     (ctx_valid_q),
    .ctx_ready     (ctx_commit.ready),
    .ctx_abort     (ctx_abort_q),
    .ctx_epoch     (ctx_epoch_q),
    .msg_valid     (msg_valid_q),
    .msg_ready     (msg.ready),
    .msg_abort     (msg_abort_q),
    .msg_epoch     (msg_epoch_q),
    .uncommitted   (uncommitted),
    .start_allowed (start_allowed_q),
    .commit_valid  (commit_valid_q),
    .abort_valid   (abort_valid_q),
    .start_pending (epoch.start_pending),
    .epoch_number  (epoch_number),
    .job_started   (epoch.job_started),
    .start_blocked (epoch.start_blocked),
    .open          (open),
    .over_jobs     (over_jobs),
    .no_abort      (seq == SEQ_IDLE || seq == SEQ_COMMIT),
    .combined_valid(drain_combiner.valid),
    .combined_epoch(drain_combiner.epoch),
    .sweep_start   (sweep_start),
    .sweep_pass    (sweep_pass),
    .sweep_fail    (sweep_fail)
);
