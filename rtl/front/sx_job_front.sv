// Job front end

module sx_job_front
  import sx_pkg::*;
  import sx_front_pkg::*;
(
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

  // Event code of a push on the status interface, written through a
  // concatenation, because a type taken from an interface port does not
  // resolve in every tool
  localparam logic [1:0] JOB_OPEN_EVENT = 2'd3;

  // Registers and push
  logic                         push;
  job_desc_t                    push_desc;
  logic        [  OFFSET_W-1:0] push_offset;
  handle_t                      push_handle;
  logic        [    HANDLE_W:0] outstanding;
  logic                         queue_full;
  logic                         abort_pending;
  logic                         enable;
  logic                         fetch;
  handle_t                      fetch_handle;
  handle_t                      read_handle;
  logic        [           2:0] read_word;
  logic        [APB_DATA_W-1:0] read_data;

  // Calculator
  logic                         calc_in_valid;
  logic                         calc_in_ready;
  job_t                         calc_in_job;
  logic                         calc_out_valid;
  logic                         calc_out_ready;
  job_t                         calc_out_job;
  logic                         record_write;
  job_t                         record;

  // Head and dispatch
  logic                         head_valid;
  logic                         head_ready;
  start_info_t                  head;
  logic                         head_cancel;
  logic                         dispatch_valid;
  handle_t                      dispatch_handle;
  outcome_e                     dispatch_kind;
  reject_e                      dispatch_reject;
  epoch_t                       dispatch_epoch;
  cb_t                          dispatch_c;
  logic                         job_started;
  epoch_t                       job_epoch;

  // Status and ring
  logic        [      JOBS-1:0] final_state;
  logic        [      JOBS-1:0] taken_all;
  logic                         result_sent;
  logic                         sb_error;

  // Consumers
  logic                         out_valid       [     CONSUMERS];
  logic                         out_ready       [     CONSUMERS];
  job_t                         out_job         [     CONSUMERS];
  epoch_t                       out_epoch       [     CONSUMERS];
  logic                         out_decode      [     CONSUMERS];
  outcome_e                     out_outcome     [     CONSUMERS];

  // Boundary registers for events
  logic                         event_valid     [STATUS_SOURCES];
  logic        [           1:0] event_kind      [STATUS_SOURCES];
  handle_t                      event_handle    [STATUS_SOURCES];
  cb_t                          event_r         [STATUS_SOURCES];
  logic                         event_cb_ok     [STATUS_SOURCES];
  logic        [    ITER_W-1:0] event_iterations[STATUS_SOURCES];
  job_errors_t                  event_errors    [STATUS_SOURCES];
  logic                         commit_valid;
  epoch_t                       commit_epoch;
  logic                         abort_valid;

  // Register the status events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < STATUS_SOURCES; s++) event_valid[s] <= 1'b0;
    end else begin
      event_valid[0] <= status_intake.valid;
      event_valid[1] <= status_combiner.valid;
      event_valid[2] <= status_output.valid;
    end
  end

  always_ff @(posedge clk) begin
    event_kind[0]       <= status_intake.kind;
    event_handle[0]     <= status_intake.handle;
    event_r[0]          <= status_intake.r;
    event_cb_ok[0]      <= status_intake.cb_ok;
    event_iterations[0] <= status_intake.iterations;
    event_errors[0]     <= status_intake.errors;
    event_kind[1]       <= status_combiner.kind;
    event_handle[1]     <= status_combiner.handle;
    event_r[1]          <= status_combiner.r;
    event_cb_ok[1]      <= status_combiner.cb_ok;
    event_iterations[1] <= status_combiner.iterations;
    event_errors[1]     <= status_combiner.errors;
    event_kind[2]       <= status_output.kind;
    event_handle[2]     <= status_output.handle;
    event_r[2]          <= status_output.r;
    event_cb_ok[2]      <= status_output.cb_ok;
    event_iterations[2] <= status_output.iterations;
    event_errors[2]     <= status_output.errors;
  end

  // Report each push to the output unit
  always_ff @(posedge clk) begin
    if (!rst_n) status_front.valid <= 1'b0;
    else status_front.valid <= push;
  end

  always_ff @(posedge clk) begin
    {status_front.kind} <= JOB_OPEN_EVENT;
    status_front.handle <= push_handle;
  end

  assign status_front.r          = '0;
  assign status_front.cb_ok      = 1'b0;
  assign status_front.iterations = '0;
  assign status_front.errors     = '0;

  // Register the epoch outcomes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_valid <= 1'b0;
      abort_valid  <= 1'b0;
    end else begin
      commit_valid <= epoch.commit_valid;
      abort_valid  <= epoch.abort_valid;
    end
  end

  always_ff @(posedge clk) begin
    commit_epoch <= epoch.commit_epoch;
  end

  sx_front_regs u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .paddr              (apb.paddr),
      .psel               (apb.psel),
      .penable            (apb.penable),
      .pwrite             (apb.pwrite),
      .pwdata             (apb.pwdata),
      .prdata             (apb.prdata),
      .pready             (apb.pready),
      .pslverr            (apb.pslverr),
      .push               (push),
      .push_desc          (push_desc),
      .push_offset        (push_offset),
      .push_handle        (push_handle),
      .outstanding        (outstanding),
      .queue_full         (queue_full),
      .abort_pending      (abort_pending),
      .enable             (enable),
      .status_fetch       (fetch),
      .status_fetch_handle(fetch_handle),
      .status_handle      (read_handle),
      .status_word        (read_word),
      .status_data        (read_data),
      .result_sent        (result_sent),
      .sb_error           (sb_error),
      .rejected           (dispatch_valid && (dispatch_kind == OUTCOME_REJECTED)),
      .job_started        (job_started),
      .job_epoch          (job_epoch),
      .open_epoch         (epoch.epoch),
      .commit_valid       (commit_valid),
      .abort_valid        (abort_valid),
      .mode               (epoch.mode),
      .close_request      (epoch.close_request),
      .abort_ack          (epoch.abort_ack),
      .sb_base            (cfg.sb_base),
      .cb_shift           (cfg.cb_shift),
      .half_shift         (cfg.half_shift),
      .slot_shift         (cfg.slot_shift),
      .epoch_jobs         (cfg.epoch_jobs),
      .sweep_force        (cfg.sweep_force),
      .sweep_now          (cfg.sweep_now),
      .failed_groups      (cfg.failed_groups),
      .sweep_active       (cfg.sweep_active),
      .sweep_passed       (cfg.sweep_passed),
      .sweep_failed       (cfg.sweep_failed),
      .sweep_cycles       (cfg.sweep_cycles),
      .decoder_busy       (cfg.decoder_busy),
      .irq                (irq)
  );

  sx_front_queue u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .push           (push),
      .push_desc      (push_desc),
      .push_offset    (push_offset),
      .push_handle    (push_handle),
      .outstanding    (outstanding),
      .full           (queue_full),
      .abort_pending  (abort_pending),
      .abort_valid    (abort_valid),
      .cancel_active  (epoch.cancel_active),
      .mode           (epoch.mode),
      .queue_empty    (epoch.queue_empty),
      .calc_in_valid  (calc_in_valid),
      .calc_in_ready  (calc_in_ready),
      .calc_in_job    (calc_in_job),
      .calc_out_valid (calc_out_valid),
      .calc_out_ready (calc_out_ready),
      .calc_out_job   (calc_out_job),
      .record_write   (record_write),
      .record         (record),
      .head_valid     (head_valid),
      .head_ready     (head_ready),
      .head           (head),
      .head_cancel    (head_cancel),
      .dispatch_valid (dispatch_valid),
      .dispatch_handle(dispatch_handle),
      .final_state    (final_state),
      .taken_all      (taken_all)
  );

  sx_front_calc u_calc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (calc_in_valid),
      .in_ready (calc_in_ready),
      .in_job   (calc_in_job),
      .out_valid(calc_out_valid),
      .out_ready(calc_out_ready),
      .out_job  (calc_out_job)
  );

  sx_front_dispatch u_dispatch (
      .clk            (clk),
      .rst_n          (rst_n),
      .head_valid     (head_valid),
      .head_ready     (head_ready),
      .head           (head),
      .head_cancel    (head_cancel),
      .enable         (enable),
      .start_allowed  (epoch.start_allowed),
      .open_epoch     (epoch.epoch),
      .cancel_active  (epoch.cancel_active),
      .mode           (epoch.mode),
      .job_started    (job_started),
      .job_epoch      (job_epoch),
      .start_blocked  (epoch.start_blocked),
      .ctx_valid      (ctx.valid),
      .ctx_ready      (ctx.ready),
      .ctx_handle     (ctx.handle),
      .ctx_epoch      (ctx.epoch),
      .ctx_slot       (ctx.slot),
      .ctx_new_data   (ctx.new_data),
      .ctx_bg         (ctx.bg),
      .ctx_zc         (ctx.zc),
      .ctx_c          (ctx.c),
      .ctx_mismatch   (ctx.mismatch),
      .ctx_blocked    (ctx.blocked),
      .dispatch_valid (dispatch_valid),
      .dispatch_handle(dispatch_handle),
      .dispatch_kind  (dispatch_kind),
      .dispatch_reject(dispatch_reject),
      .dispatch_epoch (dispatch_epoch),
      .dispatch_c     (dispatch_c)
  );

  assign epoch.start_pending = ctx.valid;
  assign epoch.job_started   = job_started;

  sx_front_status u_status (
      .clk             (clk),
      .rst_n           (rst_n),
      .push            (push),
      .push_handle     (push_handle),
      .push_tag        (push_desc.host_tag),
      .push_slot       (push_desc.slot),
      .dispatch_valid  (dispatch_valid),
      .dispatch_handle (dispatch_handle),
      .dispatch_kind   (dispatch_kind),
      .dispatch_reject (dispatch_reject),
      .dispatch_epoch  (dispatch_epoch),
      .dispatch_c      (dispatch_c),
      .event_valid     (event_valid),
      .event_kind      (event_kind),
      .event_handle    (event_handle),
      .event_r         (event_r),
      .event_cb_ok     (event_cb_ok),
      .event_iterations(event_iterations),
      .event_errors    (event_errors),
      .commit_valid    (commit_valid),
      .commit_epoch    (commit_epoch),
      .abort_valid     (abort_valid),
      .fetch           (fetch),
      .fetch_handle    (fetch_handle),
      .read_handle     (read_handle),
      .read_word       (read_word),
      .read_data       (read_data),
      .final_state     (final_state),
      .result_sent     (result_sent),
      .sb_error        (sb_error)
  );

  sx_front_deliver u_deliver (
      .clk            (clk),
      .rst_n          (rst_n),
      .push           (push),
      .push_handle    (push_handle),
      .record_write   (record_write),
      .record         (record),
      .dispatch_valid (dispatch_valid),
      .dispatch_handle(dispatch_handle),
      .dispatch_kind  (dispatch_kind),
      .dispatch_reject(dispatch_reject),
      .dispatch_epoch (dispatch_epoch),
      .out_valid      (out_valid),
      .out_ready      (out_ready),
      .out_job        (out_job),
      .out_epoch      (out_epoch),
      .out_decode     (out_decode),
      .out_outcome    (out_outcome),
      .packet_valid   (packet_intake.valid),
      .packet_handle  (packet_intake.handle),
      .taken_all      (taken_all)
  );

  // Consumer ports, in pipeline order
  assign job_intake.valid     = out_valid[0];
  assign job_intake.job       = out_job[0];
  assign job_intake.epoch     = out_epoch[0];
  assign job_intake.decode    = out_decode[0];
  assign job_intake.outcome   = out_outcome[0];
  assign out_ready[0]         = job_intake.ready;
  assign job_raterec.valid    = out_valid[1];
  assign job_raterec.job      = out_job[1];
  assign job_raterec.epoch    = out_epoch[1];
  assign job_raterec.decode   = out_decode[1];
  assign job_raterec.outcome  = out_outcome[1];
  assign out_ready[1]         = job_raterec.ready;
  assign job_combiner.valid   = out_valid[2];
  assign job_combiner.job     = out_job[2];
  assign job_combiner.epoch   = out_epoch[2];
  assign job_combiner.decode  = out_decode[2];
  assign job_combiner.outcome = out_outcome[2];
  assign out_ready[2]         = job_combiner.ready;
  assign job_output.valid     = out_valid[3];
  assign job_output.job       = out_job[3];
  assign job_output.epoch     = out_epoch[3];
  assign job_output.decode    = out_decode[3];
  assign job_output.outcome   = out_outcome[3];
  assign out_ready[3]         = job_output.ready;

endmodule
