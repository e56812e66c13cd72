// Epoch manager, commit and abort

module sx_test_epochs
  import sx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sx_epoch_if.manager  epoch,
    sx_commit_if.manager ctx_commit,
    sx_commit_if.manager msg,
    sx_drain_if.manager  drain_combiner,
    sx_drain_if.manager  drain_output,

    input logic [5:0] epoch_jobs,

    // Array state
    input logic decoder_idle,
    input logic bank_waiting,
    input logic sb_writes_idle,

    // Sweep engine
    output logic sweep_wanted,
    output logic sweep_hold,
    input  logic sweep_start,
    input  logic sweep_pass,
    input  logic sweep_fail,

    // Repair map
    output logic        repair_update,
    input  logic        repair_done,
    input  array_mode_e mode
);

  localparam int COUNT_W = HANDLE_W + 1;
  localparam int AGE_SLOT_W = 2;
  localparam int AGE_W = 3;

  typedef logic [COUNT_W-1:0] count_t;

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_COMMIT,
    SEQ_ABORT_WAIT,
    SEQ_ABORT_CTX,
    SEQ_ABORT_MAP,
    SEQ_ABORT_MSG,
    SEQ_ABORT_SIGNAL
  } seq_e;

  // Epoch numbering
  epoch_t                       epoch_number;
  logic                         open;
  epoch_t                       oldest;
  logic   [          AGE_W-1:0] uncommitted;
  logic   [          AGE_W-1:0] closed_count;
  logic   [     AGE_SLOT_W-1:0] open_slot;

  // Per epoch job counts, indexed by the low bits of the epoch number
  count_t                       started         [EPOCHS_OPEN_MAX];
  count_t                       combined        [EPOCHS_OPEN_MAX];
  count_t                       output_done     [EPOCHS_OPEN_MAX];
  logic   [EPOCHS_OPEN_MAX-1:0] slot_drained;
  logic   [EPOCHS_OPEN_MAX-1:0] age_drained;
  logic   [          AGE_W-1:0] drained_prefix;

  // Totals over every epoch
  count_t                       started_total;
  count_t                       output_total;
  logic                         all_output;

  // Closing and start control
  logic   [                5:0] jobs_limit;
  logic                         close_pending;
  logic                         quiet;
  logic                         array_idle;
  logic                         open_now;
  logic                         close_now;
  count_t                       open_jobs_next;
  logic                         over_jobs;
  logic                         at_epoch_limit;

  // Commit and abort sequence
  seq_e                         seq;
  logic   [          AGE_W-1:0] qualified;
  logic   [          AGE_W-1:0] to_commit;
  logic                         ctx_done;
  logic                         msg_done;
  logic                         ctx_take;
  logic                         msg_take;
  logic                         commit_step;
  epoch_t                       newest;
  logic                         abort_any;
  logic                         start_allowed_q;
  logic                         commit_valid_q;
  epoch_t                       commit_epoch_q;
  logic                         abort_valid_q;
  logic                         cancel_active_q;
  logic                         ctx_valid_q;
  logic                         ctx_abort_q;
  epoch_t                       ctx_epoch_q;
  logic                         msg_valid_q;
  logic                         msg_abort_q;
  epoch_t                       msg_epoch_q;
  logic                         repair_update_q;

  // Treat a zero limit as one job
  assign jobs_limit = (epoch_jobs == '0) ? 6'd1 : epoch_jobs;

  assign open_slot = epoch_number[AGE_SLOT_W-1:0];
  assign closed_count = uncommitted - AGE_W'(open);

  // Check each epoch for drain
  always_comb begin
    for (int i = 0; i < EPOCHS_OPEN_MAX; i++) begin
      slot_drained[i] = (started[i] == combined[i]) && (started[i] == output_done[i]);
    end
  end

  // Count the closed, drained epochs from the oldest on
  always_comb begin
    logic run;
    run            = 1'b1;
    drained_prefix = '0;
    for (int a = 0; a < EPOCHS_OPEN_MAX; a++) begin
      age_drained[a] = slot_drained[AGE_SLOT_W'(oldest+epoch_t'(a))] && (AGE_W'(a) < closed_count);
      run            = run && age_drained[a];
      if (run) drained_prefix = AGE_W'(a + 1);
    end
  end

  assign all_output = (started_total == output_total);
  assign array_idle = decoder_idle && !bank_waiting && sb_writes_idle;

  // Open and close epochs
  assign open_now = epoch.job_started && !open;
  assign open_jobs_next = open ? started[open_slot] + 1'b1 : count_t'(1);

  // The open epoch can hold a count at or above EPOCH_JOBS after the
  // register is lowered. It then closes once no start is under way, and
  // starts are held until it has.
  assign over_jobs = open && (started[open_slot] >= count_t'(jobs_limit));

  // A start that opens the last epoch allowed leaves no job able to join it
  assign at_epoch_limit = !open && (uncommitted == AGE_W'(EPOCHS_OPEN_MAX - 1));

  // Close at a start that fills the epoch, or once no queued job could join
  // it: the queue is empty, or the head waits for an older epoch
  assign close_now = (open || epoch.job_started) && (seq == SEQ_IDLE || seq == SEQ_COMMIT) &&
      ((epoch.job_started &&
        (open_jobs_next >= count_t'(jobs_limit) || at_epoch_limit || close_pending)) ||
       (!epoch.job_started && !epoch.start_pending &&
        (epoch.queue_empty || epoch.start_blocked || ((close_pending || over_jobs) && quiet))));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_number <= '0;
      open         <= 1'b0;
    end else if (seq == SEQ_ABORT_WAIT && quiet && all_output && array_idle) begin
      // Close the open epoch so that the abort takes it too
      if (open) epoch_number <= epoch_number + 1'b1;
      open <= 1'b0;
    end else if (close_now) begin
      epoch_number <= epoch_number + 1'b1;
      open         <= 1'b0;
    end else if (open_now) begin
      open <= 1'b1;
    end
  end

  // Close on request after the jobs that may still be starting
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_pending <= 1'b0;
    end else if (close_now || seq != SEQ_IDLE && seq != SEQ_COMMIT) begin
      close_pending <= 1'b0;
    end else if (epoch.close_request && open) begin
      close_pending <= 1'b1;
    end
  end

  // No job can start while starts are held and no start request waits at
  // the context table. A request takes the open epoch number when it is
  // raised, so the epoch must not close under it.
  assign quiet = !start_allowed_q && !epoch.start_pending && !epoch.job_started;

  // Count jobs per epoch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < EPOCHS_OPEN_MAX; i++) begin
        started[i]     <= '0;
        combined[i]    <= '0;
        output_done[i] <= '0;
      end
    end else begin
      for (int i = 0; i < EPOCHS_OPEN_MAX; i++) begin
        if (open_now && open_slot == AGE_SLOT_W'(i)) begin
          started[i]     <= count_t'(1);
          combined[i]    <= '0;
          output_done[i] <= '0;
        end else begin
          if (epoch.job_started && open_slot == AGE_SLOT_W'(i)) started[i] <= started[i] + 1'b1;
          if (drain_combiner.valid && drain_combiner.epoch[AGE_SLOT_W-1:0] == AGE_SLOT_W'(i)) begin
            combined[i] <= combined[i] + 1'b1;
          end
          if (drain_output.valid && drain_output.epoch[AGE_SLOT_W-1:0] == AGE_SLOT_W'(i)) begin
            output_done[i] <= output_done[i] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_total <= '0;
      output_total  <= '0;
    end else begin
      if (epoch.job_started) started_total <= started_total + 1'b1;
      if (drain_output.valid) output_total <= output_total + 1'b1;
    end
  end

  // Count uncommitted epochs
  assign commit_step = (seq == SEQ_COMMIT) && (ctx_done || ctx_take) && (msg_done || msg_take);
  assign newest = epoch_number - 1'b1;
  assign abort_any = (uncommitted != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      oldest      <= '0;
      uncommitted <= '0;
    end else if (seq == SEQ_ABORT_SIGNAL) begin
      oldest      <= epoch_number;
      uncommitted <= '0;
    end else begin
      if (commit_step) oldest <= oldest + 1'b1;
      case ({
        open_now, commit_step
      })
        2'b10:   uncommitted <= uncommitted + 1'b1;
        2'b01:   uncommitted <= uncommitted - 1'b1;
        default: uncommitted <= uncommitted;
      endcase
    end
  end

  // Note the epochs that the running sweep will commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qualified <= '0;
    end else if (sweep_start) begin
      qualified <= drained_prefix;
    end else if (sweep_fail) begin
      qualified <= '0;
    end
  end

  // Commit and abort sequence
  assign ctx_take = ctx_commit.valid && ctx_commit.ready;
  assign msg_take = msg.valid && msg.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq       <= SEQ_IDLE;
      to_commit <= '0;
      ctx_done  <= 1'b0;
      msg_done  <= 1'b0;
    end else begin
      case (seq)
        SEQ_IDLE: begin
          ctx_done <= 1'b0;
          msg_done <= 1'b0;
          if (sweep_fail) begin
            seq <= SEQ_ABORT_WAIT;
          end else if (sweep_pass && qualified != '0) begin
            seq       <= SEQ_COMMIT;
            to_commit <= qualified;
          end
        end
        SEQ_COMMIT: begin
          if (commit_step) begin
            ctx_done  <= 1'b0;
            msg_done  <= 1'b0;
            to_commit <= to_commit - 1'b1;
            if (to_commit == AGE_W'(1)) seq <= SEQ_IDLE;
          end else begin
            if (ctx_take) ctx_done <= 1'b1;
            if (msg_take) msg_done <= 1'b1;
          end
        end
        SEQ_ABORT_WAIT: begin
          if (quiet && all_output && array_idle) begin
            seq <= (abort_any || open) ? SEQ_ABORT_CTX : SEQ_ABORT_MAP;
          end
        end
        SEQ_ABORT_CTX: begin
          if (ctx_take) seq <= SEQ_ABORT_MAP;
        end
        SEQ_ABORT_MAP: begin
          if (repair_done) seq <= abort_any ? SEQ_ABORT_MSG : SEQ_IDLE;
        end
        SEQ_ABORT_MSG: begin
          if (msg_take) seq <= SEQ_ABORT_SIGNAL;
        end
        default: begin
          seq <= SEQ_IDLE;
        end
      endcase
    end
  end

  // Commit and abort requests to the combiner and the output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_valid_q <= 1'b0;
      msg_valid_q <= 1'b0;
    end else begin
      ctx_valid_q <= 1'b0;
      msg_valid_q <= 1'b0;
      // Raise a commit only while no start waits at the context table
      if (seq == SEQ_COMMIT && !commit_step) begin
        ctx_valid_q <= !ctx_done && !ctx_take && (ctx_valid_q || !epoch.start_pending);
        msg_valid_q <= !msg_done && !msg_take && (ctx_done || ctx_take);
      end
      if (seq == SEQ_ABORT_CTX) ctx_valid_q <= !ctx_take;
      if (seq == SEQ_ABORT_MSG) msg_valid_q <= !msg_take;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_abort_q <= 1'b0;
      ctx_epoch_q <= '0;
      msg_abort_q <= 1'b0;
      msg_epoch_q <= '0;
    end else begin
      if (!ctx_valid_q) begin
        ctx_abort_q <= (seq != SEQ_COMMIT);
        ctx_epoch_q <= (seq == SEQ_COMMIT) ? oldest : newest;
      end
      if (!msg_valid_q) begin
        msg_abort_q <= (seq != SEQ_COMMIT);
        msg_epoch_q <= (seq == SEQ_COMMIT) ? oldest : newest;
      end
    end
  end

  // Stream the action bit into its enum, because a cast to a type inside the
  // interface does not resolve through a port
  assign ctx_commit.valid  = ctx_valid_q;
  assign ctx_commit.action = ctx_commit.action_e'(ctx_abort_q);
  assign ctx_commit.epoch  = ctx_epoch_q;
  assign msg.valid         = msg_valid_q;
  assign msg.action        = msg.action_e'(msg_abort_q);
  assign msg.epoch         = msg_epoch_q;

  // Repair map update while the array is idle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repair_update_q <= 1'b0;
    end else begin
      repair_update_q <= (seq == SEQ_ABORT_WAIT) && quiet && all_output && array_idle &&
          !abort_any && !open;
      if (seq == SEQ_ABORT_CTX && ctx_take) repair_update_q <= 1'b1;
    end
  end

  assign repair_update = repair_update_q;

  // Epoch outputs to the front end
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_allowed_q <= 1'b0;
      commit_valid_q  <= 1'b0;
      commit_epoch_q  <= '0;
      abort_valid_q   <= 1'b0;
      cancel_active_q <= 1'b0;
    end else begin
      start_allowed_q <= (seq == SEQ_IDLE || seq == SEQ_COMMIT) && !close_pending && !over_jobs &&
          (mode != MODE_FAILED) && (uncommitted < AGE_W'(EPOCHS_OPEN_MAX)) &&
          !(open_now && uncommitted == AGE_W'(EPOCHS_OPEN_MAX - 1));
      // Mark the jobs committed with the context flip, so that the status
      // table shows the commit before its message leaves
      commit_valid_q <= (seq == SEQ_COMMIT) && ctx_take;
      if ((seq == SEQ_COMMIT) && ctx_take) commit_epoch_q <= oldest;
      abort_valid_q <= (seq == SEQ_ABORT_SIGNAL);
      if (seq == SEQ_ABORT_SIGNAL) begin
        cancel_active_q <= 1'b1;
      end else if (epoch.abort_ack) begin
        cancel_active_q <= 1'b0;
      end
    end
  end

  assign epoch.start_allowed = start_allowed_q;
  assign epoch.epoch         = epoch_number;
  assign epoch.commit_valid  = commit_valid_q;
  assign epoch.commit_epoch  = commit_epoch_q;
  assign epoch.abort_valid   = abort_valid_q;
  assign epoch.cancel_active = cancel_active_q;
  assign epoch.mode          = mode;

  // Ask for a sweep while the oldest epoch has drained, and keep sweeps
  // away from a commit or abort in progress
  assign sweep_wanted        = (drained_prefix != '0) && (seq == SEQ_IDLE);
  assign sweep_hold          = (seq != SEQ_IDLE) || (mode == MODE_FAILED);

  // Unused drain fields
  logic unused;
  assign unused = ^{drain_combiner.handle, drain_output.handle};

endmodule
