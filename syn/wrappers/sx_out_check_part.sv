// CRC and output check layout part

module sx_out_check_part
  import sx_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    // Job records
    input  logic                                          job_valid,
    output logic                                          job_ready,
    input  job_t                                          job_job,
    input  epoch_t                                        job_epoch,
    input  logic                                          job_decode,
    input  logic        [               1:0]              job_outcome,
    // CRC checks for the sequencer
    input  logic                                          check_req_valid,
    output logic                                          check_req_ready,
    input  decode_cb_t                                    check_req_cb,
    input  info_rot_t                                     check_req_rot,
    input  logic                                          check_req_final,
    input  logic                                          check_req_syndrome_ok,
    input  logic        [        ITER_W-1:0]              check_req_iterations,
    output logic                                          check_resp_valid,
    output logic                                          check_resp_crc_ok,
    // Hard-decision readout
    output logic                                          readout_rd_en,
    output logic        [   BANK_ADDR_W-1:0]              readout_rd_addr,
    input  logic        [         LANES-1:0]              readout_rd_hard,
    // Repair map
    input  array_mode_e                                   repair_mode,
    input  group_mask_t                                   repair_group_enable,
    input  logic                                          repair_half_high,
    input  logic        [LOGICAL_GROUPS-1:0][GROUP_W-1:0] repair_logical_to_physical,
    // Result stream
    output logic                                          res_tvalid,
    input  logic                                          res_tready,
    output logic        [     RES_BUS_W-1:0]              res_tdata,
    output logic                                          res_tlast,
    // Status
    input  logic                                          status_front_valid,
    input  logic        [               1:0]              status_front_kind,
    input  handle_t                                       status_front_handle,
    input  cb_t                                           status_front_r,
    input  logic                                          status_front_cb_ok,
    input  logic        [        ITER_W-1:0]              status_front_iterations,
    input  job_errors_t                                   status_front_errors,
    input  logic                                          status_intake_valid,
    input  logic        [               1:0]              status_intake_kind,
    input  handle_t                                       status_intake_handle,
    input  cb_t                                           status_intake_r,
    input  logic                                          status_intake_cb_ok,
    input  logic        [        ITER_W-1:0]              status_intake_iterations,
    input  job_errors_t                                   status_intake_errors,
    input  logic                                          status_combiner_valid,
    input  logic        [               1:0]              status_combiner_kind,
    input  handle_t                                       status_combiner_handle,
    input  cb_t                                           status_combiner_r,
    input  logic                                          status_combiner_cb_ok,
    input  logic        [        ITER_W-1:0]              status_combiner_iterations,
    input  job_errors_t                                   status_combiner_errors,
    output logic                                          status_valid,
    output logic        [               1:0]              status_kind,
    output handle_t                                       status_handle,
    output cb_t                                           status_r,
    output logic                                          status_cb_ok,
    output logic        [        ITER_W-1:0]              status_iterations,
    output job_errors_t                                   status_errors,
    // Drain
    output logic                                          drain_valid,
    output handle_t                                       drain_handle,
    output epoch_t                                        drain_epoch,
    // Commit and abort messages
    input  logic                                          msg_valid,
    output logic                                          msg_ready,
    input  logic                                          msg_action,
    input  epoch_t                                        msg_epoch
);

  sx_job_if job ();
  sx_check_if check ();
  sx_readout_if readout ();
  sx_repair_if repair ();
  sx_axis_if #(.DATA_W(RES_BUS_W)) res ();
  sx_status_if status ();
  sx_status_if status_front ();
  sx_status_if status_intake ();
  sx_status_if status_combiner ();
  sx_drain_if drain ();
  sx_commit_if msg ();

  // Job records
  assign job.valid                  = job_valid;
  assign job_ready                  = job.ready;
  assign job.job                    = job_job;
  assign job.epoch                  = job_epoch;
  assign job.decode                 = job_decode;
  assign job.outcome                = outcome_e'(job_outcome);

  // CRC checks for the sequencer
  assign check.req_valid            = check_req_valid;
  assign check_req_ready            = check.req_ready;
  assign check.req_cb               = check_req_cb;
  assign check.req_rot              = check_req_rot;
  assign check.req_final            = check_req_final;
  assign check.req_syndrome_ok      = check_req_syndrome_ok;
  assign check.req_iterations       = check_req_iterations;
  assign check_resp_valid           = check.resp_valid;
  assign check_resp_crc_ok          = check.resp_crc_ok;

  // Hard-decision readout
  assign readout_rd_en              = readout.rd_en;
  assign readout_rd_addr            = readout.rd_addr;
  assign readout.rd_hard            = readout_rd_hard;

  // Repair map
  assign repair.mode                = repair_mode;
  assign repair.group_enable        = repair_group_enable;
  assign repair.half_high           = repair_half_high;
  assign repair.logical_to_physical = repair_logical_to_physical;

  // Result stream
  assign res_tvalid                 = res.tvalid;
  assign res.tready                 = res_tready;
  assign res_tdata                  = res.tdata;
  assign res_tlast                  = res.tlast;

  // Status
  assign status_valid               = status.valid;
  assign status_kind                = status.kind;
  assign status_handle              = status.handle;
  assign status_r                   = status.r;
  assign status_cb_ok               = status.cb_ok;
  assign status_iterations          = status.iterations;
  assign status_errors              = status.errors;

  // Drain
  assign drain_valid                = drain.valid;
  assign drain_handle               = drain.handle;
  assign drain_epoch                = drain.epoch;

  // Commit and abort messages
  // The action type is declared inside the interface and cannot be named
  // here, so it is streamed in as bits.
  assign msg.valid                  = msg_valid;
  assign msg_ready                  = msg.ready;
  assign msg.action                 = {>>{msg_action}};
  assign msg.epoch                  = msg_epoch;

  assign status_front.valid         = status_front_valid;
  assign status_front.kind          = {>>{status_front_kind}};
  assign status_front.handle        = status_front_handle;
  assign status_front.r             = status_front_r;
  assign status_front.cb_ok         = status_front_cb_ok;
  assign status_front.iterations    = status_front_iterations;
  assign status_front.errors        = status_front_errors;

  assign status_intake.valid        = status_intake_valid;
  assign status_intake.kind         = {>>{status_intake_kind}};
  assign status_intake.handle       = status_intake_handle;
  assign status_intake.r            = status_intake_r;
  assign status_intake.cb_ok        = status_intake_cb_ok;
  assign status_intake.iterations   = status_intake_iterations;
  assign status_intake.errors       = status_intake_errors;

  assign status_combiner.valid      = status_combiner_valid;
  assign status_combiner.kind       = {>>{status_combiner_kind}};
  assign status_combiner.handle     = status_combiner_handle;
  assign status_combiner.r          = status_combiner_r;
  assign status_combiner.cb_ok      = status_combiner_cb_ok;
  assign status_combiner.iterations = status_combiner_iterations;
  assign status_combiner.errors     = status_combiner_errors;

  sx_crc_output u_unit (
      .clk            (clk),
      .rst_n          (rst_n),
      .job            (job),
      .check          (check),
      .readout        (readout),
      .repair         (repair),
      .res            (res),
      .status         (status),
      .status_front   (status_front),
      .status_intake  (status_intake),
      .status_combiner(status_combiner),
      .drain          (drain),
      .msg            (msg)
  );

endmodule
