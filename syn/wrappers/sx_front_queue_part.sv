// Job queue layout part

module sx_front_queue_part
  import sx_pkg::*;
  import sx_front_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // APB
    input  logic        [APB_ADDR_W-1:0] apb_paddr,
    input  logic                         apb_psel,
    input  logic                         apb_penable,
    input  logic                         apb_pwrite,
    input  logic        [APB_DATA_W-1:0] apb_pwdata,
    output logic        [APB_DATA_W-1:0] apb_prdata,
    output logic                         apb_pready,
    output logic                         apb_pslverr,
    // Status table window
    output logic                         status_fetch,
    output handle_t                      status_fetch_handle,
    output handle_t                      status_handle,
    output logic        [           2:0] status_word,
    input  logic        [APB_DATA_W-1:0] status_data,
    input  logic        [      JOBS-1:0] final_state,
    input  logic                         result_sent,
    input  logic                         sb_error,
    // Epochs
    input  logic                         epoch_start_allowed,
    input  epoch_t                       epoch_epoch,
    input  logic                         commit_valid,
    input  logic                         abort_valid,
    input  logic                         epoch_cancel_active,
    input  array_mode_e                  epoch_mode,
    output logic                         epoch_job_started,
    output logic                         epoch_queue_empty,
    output logic                         epoch_close_request,
    output logic                         epoch_abort_ack,
    output logic                         epoch_start_blocked,
    // Calculator
    output logic                         calc_in_valid,
    input  logic                         calc_in_ready,
    output job_t                         calc_in_job,
    input  logic                         calc_out_valid,
    output logic                         calc_out_ready,
    input  job_t                         calc_out_job,
    // Job table
    output logic                         record_write,
    output job_t                         record,
    input  logic        [      JOBS-1:0] taken_all,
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
    // Dispatch decisions
    output logic                         dispatch_valid,
    output handle_t                      dispatch_handle,
    output outcome_e                     dispatch_kind,
    output reject_e                      dispatch_reject,
    output epoch_t                       dispatch_epoch,
    output cb_t                          dispatch_c,
    // Push, for the status table and the job table
    output logic                         push,
    output handle_t                      push_handle,
    output logic        [HOST_TAG_W-1:0] push_tag,
    output slot_t                        push_slot,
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

  job_desc_t                  push_desc;
  logic        [OFFSET_W-1:0] push_offset;
  logic        [  HANDLE_W:0] outstanding;
  logic                       queue_full;
  logic                       abort_pending;
  logic                       enable;
  logic                       head_valid;
  logic                       head_ready;
  start_info_t                head;
  logic                       head_cancel;
  logic                       job_started;
  epoch_t                     job_epoch;

  assign push_tag          = push_desc.host_tag;
  assign push_slot         = push_desc.slot;
  assign epoch_job_started = job_started;

  sx_front_regs u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .paddr              (apb_paddr),
      .psel               (apb_psel),
      .penable            (apb_penable),
      .pwrite             (apb_pwrite),
      .pwdata             (apb_pwdata),
      .prdata             (apb_prdata),
      .pready             (apb_pready),
      .pslverr            (apb_pslverr),
      .push               (push),
      .push_desc          (push_desc),
      .push_offset        (push_offset),
      .push_handle        (push_handle),
      .outstanding        (outstanding),
      .queue_full         (queue_full),
      .abort_pending      (abort_pending),
      .enable             (enable),
      .status_fetch       (status_fetch),
      .status_fetch_handle(status_fetch_handle),
      .status_handle      (status_handle),
      .status_word        (status_word),
      .status_data        (status_data),
      .result_sent        (result_sent),
      .sb_error           (sb_error),
      .rejected           (dispatch_valid && (dispatch_kind == OUTCOME_REJECTED)),
      .job_started        (job_started),
      .job_epoch          (job_epoch),
      .open_epoch         (epoch_epoch),
      .commit_valid       (commit_valid),
      .abort_valid        (abort_valid),
      .mode               (epoch_mode),
      .close_request      (epoch_close_request),
      .abort_ack          (epoch_abort_ack),
      .sb_base            (cfg_sb_base),
      .cb_shift           (cfg_cb_shift),
      .half_shift         (cfg_half_shift),
      .slot_shift         (cfg_slot_shift),
      .epoch_jobs         (cfg_epoch_jobs),
      .sweep_force        (cfg_sweep_force),
      .sweep_now          (cfg_sweep_now),
      .failed_groups      (cfg_failed_groups),
      .sweep_active       (cfg_sweep_active),
      .sweep_passed       (cfg_sweep_passed),
      .sweep_failed       (cfg_sweep_failed),
      .sweep_cycles       (cfg_sweep_cycles),
      .decoder_busy       (cfg_decoder_busy),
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
      .cancel_active  (epoch_cancel_active),
      .mode           (epoch_mode),
      .queue_empty    (epoch_queue_empty),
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

  sx_front_dispatch u_dispatch (
      .clk            (clk),
      .rst_n          (rst_n),
      .head_valid     (head_valid),
      .head_ready     (head_ready),
      .head           (head),
      .head_cancel    (head_cancel),
      .enable         (enable),
      .start_allowed  (epoch_start_allowed),
      .open_epoch     (epoch_epoch),
      .cancel_active  (epoch_cancel_active),
      .mode           (epoch_mode),
      .job_started    (job_started),
      .job_epoch      (job_epoch),
      .start_blocked  (epoch_start_blocked),
      .ctx_valid      (ctx_valid),
      .ctx_ready      (ctx_ready),
      .ctx_handle     (ctx_handle),
      .ctx_epoch      (ctx_epoch),
      .ctx_slot       (ctx_slot),
      .ctx_new_data   (ctx_new_data),
      .ctx_bg         (ctx_bg),
      .ctx_zc         (ctx_zc),
      .ctx_c          (ctx_c),
      .ctx_mismatch   (ctx_mismatch),
      .ctx_blocked    (ctx_blocked),
      .dispatch_valid (dispatch_valid),
      .dispatch_handle(dispatch_handle),
      .dispatch_kind  (dispatch_kind),
      .dispatch_reject(dispatch_reject),
      .dispatch_epoch (dispatch_epoch),
      .dispatch_c     (dispatch_c)
  );

endmodule
