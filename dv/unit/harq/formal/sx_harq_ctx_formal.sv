// HARQ context table proof harness

module sx_harq_ctx_formal
  import sx_pkg::*;
  import sx_harq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    ctx_valid,
    input handle_t ctx_handle,
    input epoch_t  ctx_epoch,
    input slot_t   ctx_slot,
    input logic    ctx_new_data,
    input bg_e     ctx_bg,
    input zc_t     ctx_zc,
    input cb_t     ctx_c,

    input logic   commit_valid,
    input logic   commit_abort,
    input epoch_t commit_epoch,

    input logic      snap_ready,
    input logic      cov_rd_en,
    input slot_t     cov_rd_slot,
    input logic      cov_rd_half,
    input logic      cov_wr_en,
    input slot_t     cov_wr_slot,
    input logic      cov_wr_half,
    input col_mask_t cov_wr_data,
    input logic      wr_err_valid,
    input slot_t     wr_err_slot,
    input slot_t     flag_slot
);

  logic started_q = 1'b0;

  sx_ctx_if ctx ();
  sx_commit_if commit ();

  // Start the trace in reset
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  a_reset_first :
  assume property (@(posedge clk) started_q || !rst_n);

  // Drive both interfaces from free inputs
  assign ctx.valid = ctx_valid;
  assign ctx.handle = ctx_handle;
  assign ctx.epoch = ctx_epoch;
  assign ctx.slot = ctx_slot;
  assign ctx.new_data = ctx_new_data;
  assign ctx.bg = ctx_bg;
  assign ctx.zc = ctx_zc;
  assign ctx.c = ctx_c;
  assign commit.valid = commit_valid;
  assign {commit.action} = commit_abort;
  assign commit.epoch = commit_epoch;

  sx_harq_ctx u_ctx (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx         (ctx),
      .commit      (commit),
      .snap_valid  (),
      .snap_ready  (snap_ready),
      .snap        (),
      .cov_rd_en   (cov_rd_en),
      .cov_rd_slot (cov_rd_slot),
      .cov_rd_half (cov_rd_half),
      .cov_rd_data (),
      .cov_wr_en   (cov_wr_en),
      .cov_wr_slot (cov_wr_slot),
      .cov_wr_half (cov_wr_half),
      .cov_wr_data (cov_wr_data),
      .wr_err_valid(wr_err_valid),
      .wr_err_slot (wr_err_slot),
      .flag_slot   (flag_slot),
      .flag_wr_err ()
  );

endmodule
