// Online test and repair

module sx_online_test
  import sx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sx_epoch_if.manager    epoch,
    sx_commit_if.manager   ctx_commit,
    sx_commit_if.manager   msg,
    sx_drain_if.manager    drain_combiner,
    sx_drain_if.manager    drain_output,
    sx_repair_if.manager   repair,
    sx_lane_test_if.tester lane_test,
    sx_cfg_if.tester       cfg,
    sx_sweep_if.tester     sweep
);

  logic                      sweep_wanted;
  logic                      sweep_hold;
  logic                      sweep_start;
  logic                      sweep_pass;
  logic                      sweep_fail;
  logic        [GROUP_W-1:0] fail_group;
  logic                      sweep_active;
  logic        [       31:0] sweep_cycles;
  logic                      repair_update;
  logic                      repair_done;
  array_mode_e               mode;
  logic                      half_high;
  group_mask_t               failed;

  sx_test_epochs u_epochs (
      .clk           (clk),
      .rst_n         (rst_n),
      .epoch         (epoch),
      .ctx_commit    (ctx_commit),
      .msg           (msg),
      .drain_combiner(drain_combiner),
      .drain_output  (drain_output),
      .epoch_jobs    (cfg.epoch_jobs),
      .decoder_idle  (sweep.decoder_idle),
      .bank_waiting  (sweep.bank_waiting),
      .sb_writes_idle(sweep.sb_writes_idle),
      .sweep_wanted  (sweep_wanted),
      .sweep_hold    (sweep_hold),
      .sweep_start   (sweep_start),
      .sweep_pass    (sweep_pass),
      .sweep_fail    (sweep_fail),
      .repair_update (repair_update),
      .repair_done   (repair_done),
      .mode          (mode)
  );

  sx_test_sweep u_sweep (
      .clk         (clk),
      .rst_n       (rst_n),
      .sweep       (sweep),
      .lane_test   (lane_test),
      .sweep_now   (cfg.sweep_now),
      .sweep_force (cfg.sweep_force),
      .sweep_wanted(sweep_wanted),
      .sweep_hold  (sweep_hold),
      .failed      (failed),
      .mode        (mode),
      .half_high   (half_high),
      .sweep_start (sweep_start),
      .sweep_pass  (sweep_pass),
      .sweep_fail  (sweep_fail),
      .fail_group  (fail_group),
      .sweep_active(sweep_active),
      .sweep_cycles(sweep_cycles)
  );

  sx_test_repair u_repair (
      .clk       (clk),
      .rst_n     (rst_n),
      .repair    (repair),
      .mark_valid(sweep_fail),
      .mark_group(fail_group),
      .failed    (failed),
      .update    (repair_update),
      .done      (repair_done),
      .mode      (mode),
      .half_high (half_high)
  );

  // Statistics
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.failed_groups <= '0;
      cfg.sweep_passed  <= 1'b0;
      cfg.sweep_failed  <= 1'b0;
    end else begin
      cfg.failed_groups <= failed;
      cfg.sweep_passed  <= sweep_pass;
      cfg.sweep_failed  <= sweep_fail;
    end
  end

  assign cfg.sweep_active = sweep_active;
  assign cfg.sweep_cycles = sweep_cycles;

endmodule
