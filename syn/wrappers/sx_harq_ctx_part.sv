// HARQ context table half-slot layout part

module sx_harq_ctx_part
  import sx_pkg::*;
  import sx_harq_pkg::*;
#(
    localparam int KEPT_SLOT_W = SLOT_W - 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Job start
    input  logic                        ctx_valid,
    output logic                        ctx_ready,
    input  handle_t                     ctx_handle,
    input  epoch_t                      ctx_epoch,
    input  logic      [KEPT_SLOT_W-1:0] ctx_slot,
    input  logic                        ctx_new_data,
    input  bg_e                         ctx_bg,
    input  zc_t                         ctx_zc,
    input  cb_t                         ctx_c,
    output logic                        ctx_mismatch,
    output logic                        ctx_blocked,
    // Commit and abort
    // The action type is declared inside the interface and cannot be named
    // here, so the action is streamed in as a bit.
    input  logic                        commit_valid,
    output logic                        commit_ready,
    input  logic                        commit_action,
    input  epoch_t                      commit_epoch,
    // Context of each started job
    output logic                        snap_valid,
    input  logic                        snap_ready,
    output ctx_snap_t                   snap,
    // Coverage of the halves
    input  logic                        cov_rd_en,
    input  logic      [KEPT_SLOT_W-1:0] cov_rd_slot,
    input  logic                        cov_rd_half,
    output col_mask_t                   cov_rd_data,
    input  logic                        cov_wr_en,
    input  logic      [KEPT_SLOT_W-1:0] cov_wr_slot,
    input  logic                        cov_wr_half,
    input  col_mask_t                   cov_wr_data,
    // Write errors
    input  logic                        wr_err_valid,
    input  logic      [KEPT_SLOT_W-1:0] wr_err_slot,
    input  logic      [KEPT_SLOT_W-1:0] flag_slot,
    output logic                        flag_wr_err
);

  sx_ctx_if ctx ();
  sx_commit_if commit ();

  // Job start. The top bit of every slot number is tied to zero, so
  // synthesis removes the flags, epoch compares and lookups of the upper
  // half of the slots, which repeat those of the lower half.
  assign ctx.valid     = ctx_valid;
  assign ctx_ready     = ctx.ready;
  assign ctx.handle    = ctx_handle;
  assign ctx.epoch     = ctx_epoch;
  assign ctx.slot      = slot_t'(ctx_slot);
  assign ctx.new_data  = ctx_new_data;
  assign ctx.bg        = ctx_bg;
  assign ctx.zc        = ctx_zc;
  assign ctx.c         = ctx_c;
  assign ctx_mismatch  = ctx.mismatch;
  assign ctx_blocked   = ctx.blocked;

  // Commit and abort
  assign commit.valid  = commit_valid;
  assign commit_ready  = commit.ready;
  assign commit.action = {>>{commit_action}};
  assign commit.epoch  = commit_epoch;

  sx_harq_ctx u_ctx (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx         (ctx),
      .commit      (commit),
      .snap_valid  (snap_valid),
      .snap_ready  (snap_ready),
      .snap        (snap),
      .cov_rd_en   (cov_rd_en),
      .cov_rd_slot (slot_t'(cov_rd_slot)),
      .cov_rd_half (cov_rd_half),
      .cov_rd_data (cov_rd_data),
      .cov_wr_en   (cov_wr_en),
      .cov_wr_slot (slot_t'(cov_wr_slot)),
      .cov_wr_half (cov_wr_half),
      .cov_wr_data (cov_wr_data),
      .wr_err_valid(wr_err_valid),
      .wr_err_slot (slot_t'(wr_err_slot)),
      .flag_slot   (slot_t'(flag_slot)),
      .flag_wr_err (flag_wr_err)
  );

endmodule
