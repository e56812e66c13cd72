// HARQ combiner and soft-buffer DMA

module sx_harq_combiner
  import sx_pkg::*;
  import sx_harq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sx_job_if.sink        job,
    sx_ctx_if.holder      ctx,
    sx_ibuf_if.reader     ibuf,
    sx_axi_if.manager     sb,
    sx_load_if.loader     load,
    sx_commit_if.follower commit,
    sx_drain_if.reporter  drain,
    sx_status_if.reporter status,
    sx_cfg_if.soft_buffer cfg
);

  // Context table
  logic                              snap_valid;
  logic                              snap_ready;
  ctx_snap_t                         snap;
  logic                              cov_rd_en;
  slot_t                             cov_rd_slot;
  logic                              cov_rd_half;
  col_mask_t                         cov_rd_data;
  logic                              cov_wr_en;
  slot_t                             cov_wr_slot;
  logic                              cov_wr_half;
  col_mask_t                         cov_wr_data;
  logic                              ctx_wr_err_valid;
  slot_t                             ctx_wr_err_slot;
  slot_t                             ctx_flag_slot;
  logic                              ctx_flag_wr_err;

  // Plans
  logic                              plan_in_valid;
  logic                              plan_in_ready;
  walk_plan_t                        walk_plans       [PLANS];
  pass_plan_t                        pass_plans       [PLANS];
  stage_plan_t                       stage_plans      [PLANS];
  logic        [          PLANS-1:0] plan_valid;
  logic                              free_valid;
  logic        [         PLAN_W-1:0] free_index;
  logic                              track_valid;
  logic                              track_ready;
  logic        [        TRACK_W-1:0] track_index;
  handle_t                           track_handle;
  epoch_t                            track_epoch;
  slot_t                             track_slot;

  // Slot buffers and writes
  logic                              head_valid;
  item_t                             head_item;
  logic                              head_error;
  logic        [     SLOT_BUF_W-1:0] head_slot;
  logic        [     AXI_ADDR_W-1:0] head_addr;
  logic                              head_pop;
  logic                              slot_rd_en;
  logic        [SLOT_RAM_ADDR_W-1:0] slot_rd_addr;
  beat_t                             slot_rd_data;
  logic                              aw_push;
  logic                              aw_room;
  aw_req_t                           aw_req;
  logic                              w_valid;
  logic                              w_ready;
  beat_t                             w_data;
  logic                              w_last;

  // Column staging
  logic                              st_valid;
  logic                              st_ready;
  stage_beat_t                       st_beat;

  // Job intake
  sx_harq_intake u_intake (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_valid (job.valid),
      .job_decode(job.decode),
      .job_ready (job.ready),
      .snap_valid(snap_valid),
      .snap_ready(snap_ready),
      .plan_valid(plan_in_valid),
      .plan_ready(plan_in_ready)
  );

  sx_harq_ctx u_ctx (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx         (ctx),
      .commit      (commit),
      .snap_valid  (snap_valid),
      .snap_ready  (snap_ready),
      .snap        (snap),
      .cov_rd_en   (cov_rd_en),
      .cov_rd_slot (cov_rd_slot),
      .cov_rd_half (cov_rd_half),
      .cov_rd_data (cov_rd_data),
      .cov_wr_en   (cov_wr_en),
      .cov_wr_slot (cov_wr_slot),
      .cov_wr_half (cov_wr_half),
      .cov_wr_data (cov_wr_data),
      .wr_err_valid(ctx_wr_err_valid),
      .wr_err_slot (ctx_wr_err_slot),
      .flag_slot   (ctx_flag_slot),
      .flag_wr_err (ctx_flag_wr_err)
  );

  sx_harq_plan u_plan (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (plan_in_valid),
      .in_ready    (plan_in_ready),
      .in_job      (job.job),
      .in_epoch    (job.epoch),
      .in_snap     (snap),
      .sb_base     (cfg.sb_base),
      .cb_shift    (cfg.cb_shift),
      .half_shift  (cfg.half_shift),
      .slot_shift  (cfg.slot_shift),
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
      .walk_plans  (walk_plans),
      .pass_plans  (pass_plans),
      .stage_plans (stage_plans),
      .plan_valid  (plan_valid),
      .free_valid  (free_valid),
      .free_index  (free_index)
  );

  sx_sb_dma u_dma (
      .clk             (clk),
      .rst_n           (rst_n),
      .sb              (sb),
      .plans           (walk_plans),
      .plan_valid      (plan_valid),
      .track_valid     (track_valid),
      .track_ready     (track_ready),
      .track_index     (track_index),
      .track_handle    (track_handle),
      .track_epoch     (track_epoch),
      .track_slot      (track_slot),
      .head_valid      (head_valid),
      .head_item       (head_item),
      .head_error      (head_error),
      .head_slot       (head_slot),
      .head_addr       (head_addr),
      .head_pop        (head_pop),
      .slot_rd_en      (slot_rd_en),
      .slot_rd_addr    (slot_rd_addr),
      .slot_rd_data    (slot_rd_data),
      .aw_push         (aw_push),
      .aw_room         (aw_room),
      .aw_req          (aw_req),
      .w_valid         (w_valid),
      .w_ready         (w_ready),
      .w_data          (w_data),
      .w_last          (w_last),
      .drain           (drain),
      .status          (status),
      .ctx_wr_err_valid(ctx_wr_err_valid),
      .ctx_wr_err_slot (ctx_wr_err_slot),
      .ctx_flag_slot   (ctx_flag_slot),
      .ctx_flag_wr_err (ctx_flag_wr_err)
  );

  sx_harq_pass u_pass (
      .clk         (clk),
      .rst_n       (rst_n),
      .plans       (pass_plans),
      .head_valid  (head_valid),
      .head_item   (head_item),
      .head_error  (head_error),
      .head_slot   (head_slot),
      .head_addr   (head_addr),
      .head_pop    (head_pop),
      .slot_rd_en  (slot_rd_en),
      .slot_rd_addr(slot_rd_addr),
      .slot_rd_data(slot_rd_data),
      .ibuf        (ibuf),
      .aw_push     (aw_push),
      .aw_room     (aw_room),
      .aw_req      (aw_req),
      .w_valid     (w_valid),
      .w_ready     (w_ready),
      .w_data      (w_data),
      .w_last      (w_last),
      .st_valid    (st_valid),
      .st_ready    (st_ready),
      .st_beat     (st_beat)
  );

  sx_harq_stage u_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .plans     (stage_plans),
      .st_valid  (st_valid),
      .st_ready  (st_ready),
      .st_beat   (st_beat),
      .load      (load),
      .free_valid(free_valid),
      .free_index(free_index)
  );

endmodule
