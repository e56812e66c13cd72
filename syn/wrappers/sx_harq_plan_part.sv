// HARQ planner layout part

module sx_harq_plan_part
  import sx_pkg::*;
  import sx_harq_pkg::*;
#(
    localparam int WALK_W  = $bits(walk_plan_t),
    localparam int PASS_W  = $bits(pass_plan_t),
    localparam int STAGE_W = $bits(stage_plan_t)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Job and its context at start
    input  logic                                    job_valid,
    output logic                                    job_ready,
    input  logic                                    job_decode,
    input  logic                                    snap_valid,
    output logic                                    snap_ready,
    input  job_t                                    in_job,
    input  epoch_t                                  in_epoch,
    input  ctx_snap_t                               in_snap,
    // Soft-buffer layout
    input  logic      [AXI_ADDR_W-1:0]              sb_base,
    input  logic      [           4:0]              cb_shift,
    input  logic      [           4:0]              half_shift,
    input  logic      [           4:0]              slot_shift,
    // Coverage of the halves
    output logic                                    cov_rd_en,
    output slot_t                                   cov_rd_slot,
    output logic                                    cov_rd_half,
    input  col_mask_t                               cov_rd_data,
    output logic                                    cov_wr_en,
    output slot_t                                   cov_wr_slot,
    output logic                                    cov_wr_half,
    output col_mask_t                               cov_wr_data,
    // Drain tracker entry
    output logic                                    track_valid,
    input  logic                                    track_ready,
    input  logic      [   TRACK_W-1:0]              track_index,
    output handle_t                                 track_handle,
    output epoch_t                                  track_epoch,
    output slot_t                                   track_slot,
    // Plan table
    output logic      [     PLANS-1:0][ WALK_W-1:0] walk_plans,
    output logic      [     PLANS-1:0][ PASS_W-1:0] pass_plans,
    output logic      [     PLANS-1:0][STAGE_W-1:0] stage_plans,
    output logic      [     PLANS-1:0]              plan_valid,
    input  logic                                    free_valid,
    input  logic      [    PLAN_W-1:0]              free_index
);

  logic        in_valid;
  logic        in_ready;
  walk_plan_t  walk_plan_entry [PLANS];
  pass_plan_t  pass_plan_entry [PLANS];
  stage_plan_t stage_plan_entry[PLANS];

  // Job intake of the combiner
  sx_harq_intake u_intake (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_valid (job_valid),
      .job_decode(job_decode),
      .job_ready (job_ready),
      .snap_valid(snap_valid),
      .snap_ready(snap_ready),
      .plan_valid(in_valid),
      .plan_ready(in_ready)
  );

  // Bring the plan table out flat
  always_comb begin
    for (int plan = 0; plan < PLANS; plan++) begin
      walk_plans[plan]  = walk_plan_entry[plan];
      pass_plans[plan]  = pass_plan_entry[plan];
      stage_plans[plan] = stage_plan_entry[plan];
    end
  end

  sx_harq_plan u_plan (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_ready    (in_ready),
      .in_job      (in_job),
      .in_epoch    (in_epoch),
      .in_snap     (in_snap),
      .sb_base     (sb_base),
      .cb_shift    (cb_shift),
      .half_shift  (half_shift),
      .slot_shift  (slot_shift),
      .cov_rd_en   (cov_rd_en),
      .cov_rd_slot (cov_rd_slot),
      .cov_rd_half (cov_rd_half),
      .cov_rd_data (cov_rd_data),
      .cov_wr_en   (cov_wr_en),
      .cov_wr_slot (cov_wr_slot),
      .cov_wr_half (cov_wr_half),
      .cov_wr_data (cov_wr_data),
      .track_valid (track_valid),
      .track_ready (track_ready),
      .track_index (track_index),
      .track_handle(track_handle),
      .track_epoch (track_epoch),
      .track_slot  (track_slot),
      .walk_plans  (walk_plan_entry),
      .pass_plans  (pass_plan_entry),
      .stage_plans (stage_plan_entry),
      .plan_valid  (plan_valid),
      .free_valid  (free_valid),
      .free_index  (free_index)
  );

endmodule
