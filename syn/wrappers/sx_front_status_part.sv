// Job status layout part

module sx_front_status_part
  import sx_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // APB
    input  logic        [APB_ADDR_W-1:0] apb_paddr,
    input  logic                         apb_psel,
    input  logic                         apb_penable,
    input  logic                         apb_pwrite,
    input  logic        [APB_DATA_W-1:0] apb_pwdata,
    input  logic        [           3:0] apb_pstrb,
    input  logic        [           2:0] apb_pprot,
    output logic        [APB_DATA_W-1:0] apb_prdata,
    output logic                         apb_pready,
    output logic                         apb_pslverr,
    // Job records to the intake
    output logic                         job_intake_valid,
    input  logic                         job_intake_ready,
    output job_t                         job_intake_job,
    output epoch_t                       job_intake_epoch,
    output logic                         job_intake_decode,
    output logic        [           1:0] job_intake_outcome,
    // Job records to rate recovery
    output logic                         job_raterec_valid,
    input  logic                         job_raterec_ready,
    output job_t                         job_raterec_job,
    output epoch_t                       job_raterec_epoch,
    output logic                         job_raterec_decode,
    output logic        [           1:0] job_raterec_outcome,
    // Job records to the combiner
    output logic                         job_combiner_valid,
    input  logic                         job_combiner_ready,
    output job_t                         job_combiner_job,
    output epoch_t                       job_combiner_epoch,
    output logic                         job_combiner_decode,
    output logic        [           1:0] job_combiner_outcome,
    // Job records to the output
    output logic                         job_output_valid,
    input  logic                         job_output_ready,
    output job_t                         job_output_job,
    output epoch_t                       job_output_epoch,
    output logic                         job_output_decode,
    output logic        [           1:0] job_output_outcome,
    // HARQ context check
    output logic                         ctx_valid,
    input  logic                         ctx_ready,
    output handle_t                      ctx_handle,
    output epoch_t                       ctx_epoch,
    output slot_t                        ctx_slot,
    output logic                         ctx_new_data,
    output bg_e                          ctx_bg,
    output zc_t                          ctx_zc,
    output cb_t                          ctx_c,
    input  logic                         ctx_mismatch,
    input  logic                         ctx_blocked,
    // Epochs
    output logic                         epoch_job_started,
    output logic                         epoch_queue_empty,
    output logic                         epoch_close_request,
    output logic                         epoch_abort_ack,
    input  logic                         epoch_start_allowed,
    input  epoch_t                       epoch_epoch,
    input  logic                         epoch_commit_valid,
    input  epoch_t                       epoch_commit_epoch,
    input  logic                         epoch_abort_valid,
    input  logic                         epoch_cancel_active,
    input  array_mode_e                  epoch_mode,
    // Status from the intake
    output logic                         status_front_valid,
    output logic        [           1:0] status_front_kind,
    output handle_t                      status_front_handle,
    output cb_t                          status_front_r,
    output logic                         status_front_cb_ok,
    output logic        [    ITER_W-1:0] status_front_iterations,
    output job_errors_t                  status_front_errors,
    input  logic                         status_intake_valid,
    input  logic        [           1:0] status_intake_kind,
    input  handle_t                      status_intake_handle,
    input  cb_t                          status_intake_r,
    input  logic                         status_intake_cb_ok,
    input  logic        [    ITER_W-1:0] status_intake_iterations,
    input  job_errors_t                  status_intake_errors,
    // Packets taken by the intake
    input  logic                         packet_intake_valid,
    input  handle_t                      packet_intake_handle,
    // Status from the combiner
    input  logic                         status_combiner_valid,
    input  logic        [           1:0] status_combiner_kind,
    input  handle_t                      status_combiner_handle,
    input  cb_t                          status_combiner_r,
    input  logic                         status_combiner_cb_ok,
    input  logic        [    ITER_W-1:0] status_combiner_iterations,
    input  job_errors_t                  status_combiner_errors,
    // Status from the output
    input  logic                         status_output_valid,
    input  logic        [           1:0] status_output_kind,
    input  handle_t                      status_output_handle,
    input  cb_t                          status_output_r,
    input  logic                         status_output_cb_ok,
    input  logic        [    ITER_W-1:0] status_output_iterations,
    input  job_errors_t                  status_output_errors,
    // Configuration
    output logic        [AXI_ADDR_W-1:0] cfg_sb_base,
    output logic        [           4:0] cfg_cb_shift,
    output logic        [           4:0] cfg_half_shift,
    output logic        [           4:0] cfg_slot_shift,
    output logic        [           5:0] cfg_epoch_jobs,
    output logic        [          23:0] cfg_sweep_force,
    output logic                         cfg_sweep_now,
    input  group_mask_t                  cfg_failed_groups,
    input  logic                         cfg_sweep_active,
    input  logic                         cfg_sweep_passed,
    input  logic                         cfg_sweep_failed,
    input  logic        [          31:0] cfg_sweep_cycles,
    input  logic                         cfg_decoder_busy,
    // Interrupt
    output logic                         irq
);

  sx_apb_if apb ();
  sx_job_if job_intake ();
  sx_job_if job_raterec ();
  sx_job_if job_combiner ();
  sx_job_if job_output ();
  sx_ctx_if ctx ();
  sx_epoch_if epoch ();
  sx_status_if status_front ();
  sx_status_if status_intake ();
  sx_status_if status_combiner ();
  sx_status_if status_output ();
  sx_packet_if packet_intake ();
  sx_cfg_if cfg ();

  // APB
  assign apb.paddr                  = apb_paddr;
  assign apb.psel                   = apb_psel;
  assign apb.penable                = apb_penable;
  assign apb.pwrite                 = apb_pwrite;
  assign apb.pwdata                 = apb_pwdata;
  assign apb.pstrb                  = apb_pstrb;
  assign apb.pprot                  = apb_pprot;
  assign apb_prdata                 = apb.prdata;
  assign apb_pready                 = apb.pready;
  assign apb_pslverr                = apb.pslverr;

  // Job records
  assign job_intake_valid           = job_intake.valid;
  assign job_intake.ready           = job_intake_ready;
  assign job_intake_job             = job_intake.job;
  assign job_intake_epoch           = job_intake.epoch;
  assign job_intake_decode          = job_intake.decode;
  assign job_intake_outcome         = job_intake.outcome;

  assign job_raterec_valid          = job_raterec.valid;
  assign job_raterec.ready          = job_raterec_ready;
  assign job_raterec_job            = job_raterec.job;
  assign job_raterec_epoch          = job_raterec.epoch;
  assign job_raterec_decode         = job_raterec.decode;
  assign job_raterec_outcome        = job_raterec.outcome;

  assign job_combiner_valid         = job_combiner.valid;
  assign job_combiner.ready         = job_combiner_ready;
  assign job_combiner_job           = job_combiner.job;
  assign job_combiner_epoch         = job_combiner.epoch;
  assign job_combiner_decode        = job_combiner.decode;
  assign job_combiner_outcome       = job_combiner.outcome;

  assign job_output_valid           = job_output.valid;
  assign job_output.ready           = job_output_ready;
  assign job_output_job             = job_output.job;
  assign job_output_epoch           = job_output.epoch;
  assign job_output_decode          = job_output.decode;
  assign job_output_outcome         = job_output.outcome;

  // HARQ context check
  assign ctx_valid                  = ctx.valid;
  assign ctx.ready                  = ctx_ready;
  assign ctx_handle                 = ctx.handle;
  assign ctx_epoch                  = ctx.epoch;
  assign ctx_slot                   = ctx.slot;
  assign ctx_new_data               = ctx.new_data;
  assign ctx_bg                     = ctx.bg;
  assign ctx_zc                     = ctx.zc;
  assign ctx_c                      = ctx.c;
  assign ctx.mismatch               = ctx_mismatch;
  assign ctx.blocked                = ctx_blocked;

  // Epochs
  assign epoch_job_started          = epoch.job_started;
  assign epoch_queue_empty          = epoch.queue_empty;
  assign epoch_close_request        = epoch.close_request;
  assign epoch_abort_ack            = epoch.abort_ack;
  assign epoch.start_allowed        = epoch_start_allowed;
  assign epoch.epoch                = epoch_epoch;
  assign epoch.commit_valid         = epoch_commit_valid;
  assign epoch.commit_epoch         = epoch_commit_epoch;
  assign epoch.abort_valid          = epoch_abort_valid;
  assign epoch.cancel_active        = epoch_cancel_active;
  assign epoch.mode                 = epoch_mode;

  // Status
  // The event type is declared inside the interface and cannot be named here,
  // so the kind is streamed in as bits.
  assign status_intake.valid        = status_intake_valid;
  assign status_intake.kind         = {>>{status_intake_kind}};
  assign status_intake.handle       = status_intake_handle;
  assign status_intake.r            = status_intake_r;
  assign status_intake.cb_ok        = status_intake_cb_ok;
  assign status_intake.iterations   = status_intake_iterations;
  assign status_intake.errors       = status_intake_errors;
  assign packet_intake.valid        = packet_intake_valid;
  assign packet_intake.handle       = packet_intake_handle;

  assign status_combiner.valid      = status_combiner_valid;
  assign status_combiner.kind       = {>>{status_combiner_kind}};
  assign status_combiner.handle     = status_combiner_handle;
  assign status_combiner.r          = status_combiner_r;
  assign status_combiner.cb_ok      = status_combiner_cb_ok;
  assign status_combiner.iterations = status_combiner_iterations;
  assign status_combiner.errors     = status_combiner_errors;

  assign status_output.valid        = status_output_valid;
  assign status_output.kind         = {>>{status_output_kind}};
  assign status_output.handle       = status_output_handle;
  assign status_output.r            = status_output_r;
  assign status_output.cb_ok        = status_output_cb_ok;
  assign status_output.iterations   = status_output_iterations;
  assign status_output.errors       = status_output_errors;

  assign status_front_valid         = status_front.valid;
  assign status_front_kind          = status_front.kind;
  assign status_front_handle        = status_front.handle;
  assign status_front_r             = status_front.r;
  assign status_front_cb_ok         = status_front.cb_ok;
  assign status_front_iterations    = status_front.iterations;
  assign status_front_errors        = status_front.errors;

  // Configuration
  assign cfg_sb_base                = cfg.sb_base;
  assign cfg_cb_shift               = cfg.cb_shift;
  assign cfg_half_shift             = cfg.half_shift;
  assign cfg_slot_shift             = cfg.slot_shift;
  assign cfg_epoch_jobs             = cfg.epoch_jobs;
  assign cfg_sweep_force            = cfg.sweep_force;
  assign cfg_sweep_now              = cfg.sweep_now;
  assign cfg.failed_groups          = cfg_failed_groups;
  assign cfg.sweep_active           = cfg_sweep_active;
  assign cfg.sweep_passed           = cfg_sweep_passed;
  assign cfg.sweep_failed           = cfg_sweep_failed;
  assign cfg.sweep_cycles           = cfg_sweep_cycles;
  assign cfg.decoder_busy           = cfg_decoder_busy;

  sx_job_front u_unit (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb            (apb),
      .job_intake     (job_intake),
      .job_raterec    (job_raterec),
      .job_combiner   (job_combiner),
      .job_output     (job_output),
      .ctx            (ctx),
      .epoch          (epoch),
      .status_intake  (status_intake),
      .status_combiner(status_combiner),
      .status_output  (status_output),
      .status_front   (status_front),
      .packet_intake  (packet_intake),
      .cfg            (cfg),
      .irq            (irq)
  );

endmodule
