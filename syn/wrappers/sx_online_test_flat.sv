// Online test and repair with flat ports

module sx_online_test_flat
  import sx_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    // Epochs
    input  logic                                          epoch_job_started,
    input  logic                                          epoch_queue_empty,
    input  logic                                          epoch_close_request,
    input  logic                                          epoch_abort_ack,
    output logic                                          epoch_start_allowed,
    output epoch_t                                        epoch_epoch,
    output logic                                          epoch_commit_valid,
    output epoch_t                                        epoch_commit_epoch,
    output logic                                          epoch_abort_valid,
    output logic                                          epoch_cancel_active,
    output array_mode_e                                   epoch_mode,
    // Context commit
    output logic                                          ctx_commit_valid,
    input  logic                                          ctx_commit_ready,
    output logic                                          ctx_commit_action,
    output epoch_t                                        ctx_commit_epoch,
    // Commit and abort messages
    output logic                                          msg_valid,
    input  logic                                          msg_ready,
    output logic                                          msg_action,
    output epoch_t                                        msg_epoch,
    // Drain from the combiner
    input  logic                                          drain_combiner_valid,
    input  handle_t                                       drain_combiner_handle,
    input  epoch_t                                        drain_combiner_epoch,
    // Drain from the output
    input  logic                                          drain_output_valid,
    input  handle_t                                       drain_output_handle,
    input  epoch_t                                        drain_output_epoch,
    // Repair map
    output array_mode_e                                   repair_mode,
    output group_mask_t                                   repair_group_enable,
    output logic                                          repair_half_high,
    output logic        [LOGICAL_GROUPS-1:0][GROUP_W-1:0] repair_logical_to_physical,
    // Lane tests
    output logic                                          lane_test_active,
    output logic        [       GROUP_W-1:0]              lane_test_group,
    output logic                                          lane_test_valid,
    output logic        [               1:0]              lane_test_stage,
    output logic        [       SHIFT_W-1:0]              lane_test_rotate,
    output logic        [   GROUP_LANES-1:0][ POST_W-1:0] lane_test_data,
    output logic        [               1:0]              lane_test_np_op,
    output logic                                          lane_test_beat_store,
    output logic        [               9:0]              lane_test_np_control,
    output logic                                          lane_test_state_view,
    output logic                                          lane_test_leg,
    output logic                                          lane_test_leg_self,
    output logic                                          lane_test_leg_far,
    output logic        [       GROUP_W-1:0]              lane_test_beat_source,
    output logic        [               3:0]              lane_test_beat_level,
    output logic                                          lane_test_beat_low,
    output logic                                          lane_test_next_valid,
    output logic        [               1:0]              lane_test_next_stage,
    output logic        [       SHIFT_W-1:0]              lane_test_next_rotate,
    output logic        [       GROUP_W-1:0]              lane_test_next_beat_source,
    output logic        [               3:0]              lane_test_next_beat_level,
    output logic                                          lane_test_next_beat_low,
    input  logic                                          lane_test_resp_valid,
    input  logic        [   GROUP_LANES-1:0][ POST_W-1:0] lane_test_resp_data,
    input  logic        [   GROUP_LANES-1:0]              lane_test_resp_flags,
    // Sweep registers
    input  logic        [               5:0]              cfg_epoch_jobs,
    input  logic        [              23:0]              cfg_sweep_force,
    input  logic                                          cfg_sweep_now,
    output group_mask_t                                   cfg_failed_groups,
    output logic                                          cfg_sweep_active,
    output logic                                          cfg_sweep_passed,
    output logic                                          cfg_sweep_failed,
    output logic        [              31:0]              cfg_sweep_cycles,
    // Sweep hand-over
    input  logic                                          sweep_decoder_idle,
    input  logic                                          sweep_test_grant,
    input  logic                                          sweep_bank_waiting,
    input  logic                                          sweep_sb_writes_idle,
    output logic                                          sweep_test_request,
    output logic                                          sweep_bank_hold,
    output logic                                          sweep_bank_select,
    output logic        [       GROUP_W-1:0]              sweep_bank_group,
    output logic                                          sweep_bank_load,
    output logic        [   GROUP_LANES-1:0][ POST_W-1:0] sweep_bank_load_data,
    input  logic                                          sweep_bank_read_valid,
    input  logic        [   GROUP_LANES-1:0][ POST_W-1:0] sweep_bank_read_data
);

  sx_epoch_if epoch ();
  sx_commit_if ctx_commit ();
  sx_commit_if msg ();
  sx_drain_if drain_combiner ();
  sx_drain_if drain_output ();
  sx_repair_if repair ();
  sx_lane_test_if lane_test ();
  sx_cfg_if cfg ();
  sx_sweep_if sweep ();

  // Epochs
  assign epoch.job_started          = epoch_job_started;
  assign epoch.queue_empty          = epoch_queue_empty;
  assign epoch.close_request        = epoch_close_request;
  assign epoch.abort_ack            = epoch_abort_ack;
  assign epoch_start_allowed        = epoch.start_allowed;
  assign epoch_epoch                = epoch.epoch;
  assign epoch_commit_valid         = epoch.commit_valid;
  assign epoch_commit_epoch         = epoch.commit_epoch;
  assign epoch_abort_valid          = epoch.abort_valid;
  assign epoch_cancel_active        = epoch.cancel_active;
  assign epoch_mode                 = epoch.mode;

  // Context commit
  assign ctx_commit_valid           = ctx_commit.valid;
  assign ctx_commit.ready           = ctx_commit_ready;
  assign ctx_commit_action          = ctx_commit.action;
  assign ctx_commit_epoch           = ctx_commit.epoch;

  // Commit and abort messages
  assign msg_valid                  = msg.valid;
  assign msg.ready                  = msg_ready;
  assign msg_action                 = msg.action;
  assign msg_epoch                  = msg.epoch;

  // Drain from the combiner
  assign drain_combiner.valid       = drain_combiner_valid;
  assign drain_combiner.handle      = drain_combiner_handle;
  assign drain_combiner.epoch       = drain_combiner_epoch;

  // Drain from the output
  assign drain_output.valid         = drain_output_valid;
  assign drain_output.handle        = drain_output_handle;
  assign drain_output.epoch         = drain_output_epoch;

  // Repair map
  assign repair_mode                = repair.mode;
  assign repair_group_enable        = repair.group_enable;
  assign repair_half_high           = repair.half_high;
  assign repair_logical_to_physical = repair.logical_to_physical;

  // Lane tests
  assign lane_test_active           = lane_test.active;
  assign lane_test_group            = lane_test.group;
  assign lane_test_valid            = lane_test.valid;
  assign lane_test_stage            = lane_test.stage;
  assign lane_test_rotate           = lane_test.rotate;
  assign lane_test_data             = lane_test.data;
  assign lane_test_np_op            = lane_test.np_op;
  assign lane_test_beat_store       = lane_test.beat_store;
  assign lane_test_np_control       = lane_test.np_control;
  assign lane_test_state_view       = lane_test.state_view;
  assign lane_test_leg              = lane_test.leg;
  assign lane_test_leg_self         = lane_test.leg_self;
  assign lane_test_leg_far          = lane_test.leg_far;
  assign lane_test_beat_source      = lane_test.beat_source;
  assign lane_test_beat_level       = lane_test.beat_level;
  assign lane_test_beat_low         = lane_test.beat_low;
  assign lane_test_next_valid       = lane_test.next_valid;
  assign lane_test_next_stage       = lane_test.next_stage;
  assign lane_test_next_rotate      = lane_test.next_rotate;
  assign lane_test_next_beat_source = lane_test.next_beat_source;
  assign lane_test_next_beat_level  = lane_test.next_beat_level;
  assign lane_test_next_beat_low    = lane_test.next_beat_low;
  assign lane_test.resp_valid       = lane_test_resp_valid;
  assign lane_test.resp_data        = lane_test_resp_data;
  assign lane_test.resp_flags       = lane_test_resp_flags;

  // Sweep registers
  assign cfg.epoch_jobs             = cfg_epoch_jobs;
  assign cfg.sweep_force            = cfg_sweep_force;
  assign cfg.sweep_now              = cfg_sweep_now;
  assign cfg_failed_groups          = cfg.failed_groups;
  assign cfg_sweep_active           = cfg.sweep_active;
  assign cfg_sweep_passed           = cfg.sweep_passed;
  assign cfg_sweep_failed           = cfg.sweep_failed;
  assign cfg_sweep_cycles           = cfg.sweep_cycles;

  // Sweep hand-over
  assign sweep.decoder_idle         = sweep_decoder_idle;
  assign sweep_bank_hold            = sweep.bank_hold;
  assign sweep_bank_select          = sweep.bank_select;
  assign sweep_bank_group           = sweep.bank_group;
  assign sweep_bank_load            = sweep.bank_load;
  assign sweep_bank_load_data       = sweep.bank_load_data;
  assign sweep.bank_read_valid      = sweep_bank_read_valid;
  assign sweep.bank_read_data       = sweep_bank_read_data;
  assign sweep.test_grant           = sweep_test_grant;
  assign sweep.bank_waiting         = sweep_bank_waiting;
  assign sweep.sb_writes_idle       = sweep_sb_writes_idle;
  assign sweep_test_request         = sweep.test_request;

  sx_online_test u_unit (
      .clk           (clk),
      .rst_n         (rst_n),
      .epoch         (epoch),
      .ctx_commit    (ctx_commit),
      .msg           (msg),
      .drain_combiner(drain_combiner),
      .drain_output  (drain_output),
      .repair        (repair),
      .lane_test     (lane_test),
      .cfg           (cfg),
      .sweep         (sweep)
  );

endmodule
